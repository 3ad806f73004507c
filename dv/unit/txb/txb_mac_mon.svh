// txb_mac_mon: the MAC side of the TX port (mac_clk). Drives tready on ready_pct percent of
// cycles (low throughout while stall is set) and collects frames by tlast. Checks per beat
// (Unit interfaces, AXI4-Stream TX manager): tkeep all ones before the last beat and
// contiguous from bit 0, not empty, on it; no bubble: once a frame's first beat is taken,
// tvalid is high on every cycle tready is high until its last beat.
class txb_mac_mon extends omr_component;
  vif_t              vif;
  txb_scoreboard     sb;
  virtual omr_clk_if core;
  int unsigned       ready_pct                                                           = 100;
  bit                stall;
  bit                in_frame;
  byte unsigned      cur                                                            [$];
  longint unsigned   n_beats;
  longint unsigned   n_frames;
  longint unsigned   n_bubbles;
  longint unsigned   first_cycle;  // core_clk cycle of the first frame's first beat
  longint unsigned   last_cycle;  // core_clk cycle of the latest frame's last beat

  function new(string name, omr_component parent, vif_t vif, virtual omr_clk_if core,
               txb_scoreboard sb);
    super.new(name, parent);
    this.vif  = vif;
    this.core = core;
    this.sb   = sb;
  endfunction

  protected function bit keep_ok(logic [KEEP_W-1:0] k, bit last);
    bit seen_zero = 1'b0;
    if (!last) return k == '1;
    if (k[0] !== 1'b1) return 1'b0;
    for (int i = 0; i < KEEP_W; i++) begin
      if (k[i] === 1'b0) seen_zero = 1'b1;
      else if (seen_zero || k[i] !== 1'b1) return 1'b0;
    end
    return 1'b1;
  endfunction

  virtual task run();
    vif.tready <= 1'b0;
    forever begin
      @(posedge vif.mac_clk);
      if (!vif.mac_rst && vif.tready) begin
        if (vif.tvalid) begin
          if (!in_frame && n_frames == 0) first_cycle = core.cycle;
          in_frame = 1'b1;
          n_beats++;
          if (!keep_ok(vif.tkeep, vif.tlast)) begin
            void'(check(
                1'b0,
                $sformatf(
                    "tkeep 0x%0h not allowed on a beat with tlast %0d", vif.tkeep, vif.tlast)
            ));
          end
          for (int i = 0; i < KEEP_W; i++) if (vif.tkeep[i]) cur.push_back(vif.tdata[8*i+:8]);
          if (vif.tlast) begin
            n_frames++;
            last_cycle = core.cycle;
            sb.frame(cur, vif.tuser);
            cur.delete();
            in_frame = 1'b0;
          end
        end else if (in_frame) begin
          n_bubbles++;
          void'(check(
              1'b0, $sformatf("bubble inside a frame (%0d bytes taken so far)", cur.size())
          ));
        end
      end
      vif.tready <= !stall && rng.chance(ready_pct);
    end
  endtask

  virtual function void end_check();
    void'(check(!in_frame, "a frame was begun on the MAC port and not finished"));
    info($sformatf("MAC port: %0d frames, %0d beats, %0d bubbles", n_frames, n_beats, n_bubbles));
  endfunction
endclass
