// txb_pay_driver: drives one payload class's gather data stream (s_greq_data or
// s_grsp_data) as the DMA engine does (Unit interfaces, DMA client ports, Gather): each
// frame's payload from lane 0 of its first beat, keep all ones but on the last beat, err on
// the last beat of a frame whose gather failed; a frame without payload has no beat. A
// frame's beats start only once its sender has taken its credits (the gather is requested
// after that in the block) and its descriptor has been taken with its frame handle, which
// every beat carries (pairing by handle, TX frame builder chapter, Frame handles). The next
// frame is the oldest waiting frame of one queue (per queue the payload follows descriptor
// order, as the key unit and the DMA gather keep it): the oldest of all on half the picks,
// otherwise one of those chosen at random, so payload of a later queue's frame often comes
// before that of an earlier queue's frame. q holds the frames with payload only. A beat once
// offered is held until taken; gap_pct is the share of cycles without a new beat. With
// announce set, a beat that follows a cycle without a beat is announced on the stream's nxt
// port (s_greq_nxt, s_grsp_nxt) in the cycle before it is at the head, as the DMA engine
// announces a beat written into its empty output FIFO (DMA engine chapter, Frame handles on the
// gather streams); beats back to back are not announced; without it nxt stays low. While hold
// is set no new frame is begun (the current one is finished).
class txb_pay_driver extends omr_component;
  vif_t            vif;
  int              cls;
  txb_item         q                                                               [$];
  txb_item         cur;
  int unsigned     beat;
  int unsigned     gap_pct                                                              = 20;
  longint unsigned n_beats;
  int unsigned     ooo_pct                                                              = 50;
  int unsigned     n_ooo;  // frames whose payload overtook an earlier descriptor's
  bit              announce;
  bit              hold;
  longint unsigned n_announced;

  function new(string name, omr_component parent, vif_t vif, int cls);
    super.new(name, parent);
    this.vif = vif;
    this.cls = cls;
  endfunction

  function bit idle();
    return q.size() == 0 && cur == null;
  endfunction

  protected function int unsigned nbeats(txb_item it);
    return (it.paylen() + KEEP_W - 1) / KEEP_W;
  endfunction

  protected task drive_beat();
    logic        [DATA_W-1:0] d = '0;
    logic        [KEEP_W-1:0] k = '0;
    int unsigned              at = beat * KEEP_W;
    bit                       last = (beat == nbeats(cur) - 1);
    for (int i = 0; i < KEEP_W; i++) begin
      if (at + i < cur.paylen()) begin
        d[8*i+:8] = cur.payload[at+i];
        k[i]      = 1'b1;
      end
    end
    vif.pay_valid[cls] <= 1'b1;
    vif.pay_data[cls]  <= d;
    vif.pay_keep[cls]  <= k;
    vif.pay_last[cls]  <= last;
    vif.pay_err[cls]   <= last && cur.err;
    vif.pay_hdl[cls]   <= cur.hdl;
  endtask

  // The index in q of the next frame to send, or -1: among the oldest waiting frame of each
  // queue, those whose descriptor was taken.
  protected function int pick();
    bit seen[int];
    int ok  [$];
    foreach (q[i]) begin
      if (seen.exists(int'(q[i].qid))) continue;
      seen[int'(q[i].qid)] = 1'b1;
      if (q[i].hdr_done) ok.push_back(i);
    end
    if (ok.size() == 0) return -1;
    if (rng.chance(ooo_pct)) return ok[rng.range(0, ok.size()-1)];
    return ok[0];
  endfunction

  virtual task run();
    bit offered = 1'b0;
    bit announced = 1'b0;  // a beat was announced for this cycle
    bit was_valid;  // a beat was offered in the cycle that ends now
    vif.pay_nxt_valid[cls] <= 1'b0;
    vif.pay_nxt_hdl[cls]   <= '0;
    vif.pay_valid[cls]     <= 1'b0;
    vif.pay_data[cls]      <= '0;
    vif.pay_keep[cls]      <= '0;
    vif.pay_last[cls]      <= 1'b0;
    vif.pay_err[cls]       <= 1'b0;
    vif.pay_hdl[cls]       <= '0;
    forever begin
      @(posedge vif.clk);
      if (vif.rst) continue;
      was_valid = offered;
      if (offered && vif.pay_ready[cls]) begin
        offered = 1'b0;
        n_beats++;
        beat++;
        if (beat == nbeats(cur)) begin
          cur.pay_done = 1'b1;
          cur          = null;
        end
      end
      if (offered) continue;  // held until taken
      vif.pay_nxt_valid[cls] <= 1'b0;
      if (announced) begin
        // The beat announced in the cycle that ends now is at the head from this cycle.
        announced = 1'b0;
        drive_beat();
        offered = 1'b1;
        continue;
      end
      if (cur == null && !hold) begin
        int k = pick();
        if (k >= 0) begin
          cur = q[k];
          q.delete(k);
          beat = 0;
          if (k > 0) n_ooo++;
        end
      end
      if (cur != null && !rng.chance(gap_pct)) begin
        if (announce && !was_valid) begin
          vif.pay_valid[cls]     <= 1'b0;
          vif.pay_nxt_valid[cls] <= 1'b1;
          vif.pay_nxt_hdl[cls]   <= cur.hdl;
          announced = 1'b1;
          n_announced++;
        end else begin
          drive_beat();
          offered = 1'b1;
        end
      end else begin
        vif.pay_valid[cls] <= 1'b0;
      end
    end
  endtask
endclass
