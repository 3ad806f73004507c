// dma_axi_mem: AXI4 subordinate memory model on the engine's manager port. A sparse byte
// store (dma_mem); every burst gets a random latency (rd_lat_min..rd_lat_max cycles from AR
// to its first R beat, wr_lat_min..wr_lat_max from its last W beat to B); R beats of
// different IDs are interleaved (each cycle the beat comes from the previous burst or, with
// r_switch_pct, from any burst that is due) and bursts are answered out of order; B
// responses are picked at random among the due ones. arready, awready and wready are random
// (ar_rdy_pct, aw_rdy_pct, w_rdy_pct) and R has random gaps (r_gap_pct); r_in_order returns
// the bursts in AR order instead (the throughput tests). By default wready
// is high only while an AW burst awaits its W beats; with +w_early=1 W beats are also taken
// before their AW handshake (they wait in the model for their AW). Responses follow
// dma_err_plan. W beats are matched to AW bursts in AW order; the strobed bytes of every beat
// are written, also for a burst answered with an error. R and B are held until ready. Reset
// drops every burst.
class dma_axi_mem extends dma_component;
  virtual omr_dma_axi_if vif;
  dma_scoreboard sb;
  dma_cover cov;
  dma_err_plan plan;
  dma_mem store;

  int ar_rdy_pct = 100;
  int aw_rdy_pct = 100;
  int w_rdy_pct = 100;
  int r_gap_pct = 0;
  int r_switch_pct = 30;
  bit r_in_order;  // 1: R beats of the oldest due burst first, no interleave
  int rd_lat_min = 4;
  int rd_lat_max = 4;
  int wr_lat_min = 2;
  int wr_lat_max = 2;
  // 1: wready only while an AW burst awaits W beats (the subordinate waits for the address);
  // 0 (+w_early=1): W beats are also taken before their AW handshake, as AXI allows.
  bit w_needs_aw = 1'b1;

  dma_axi_burst rd_q[$];  // AR taken, R beats left
  dma_axi_burst aw_q[$];  // AW taken, W beats left, in AW order
  dma_axi_burst b_q[$];  // W complete, B not yet given
  data_t w_early_d[$];  // W beats before their AW
  keep_t w_early_s[$];
  bit w_early_l[$];
  dma_axi_burst r_cur;
  bit r_on;
  int r_beat;
  dma_axi_burst r_prev;
  dma_axi_burst b_cur;
  bit b_on;
  longint cyc;

  longint unsigned n_ar;
  longint unsigned n_aw;
  longint unsigned n_r;
  longint unsigned n_w;
  longint unsigned n_b;
  longint unsigned n_rd_err_bursts;
  longint unsigned n_wr_err_bursts;
  // W throughput window: first and last W beat and the strobed bytes between.
  longint w_first_cycle = -1;
  longint w_last_cycle;
  longint unsigned w_bytes;
  // R window: first and last R beat and the beats between.
  longint r_first_cycle = -1;
  longint r_last_cycle;
  longint unsigned r_beats;

  function new(dma_cover cov);
    super.new("axi_mem");
    this.cov   = cov;
    w_needs_aw = (plusarg_int("w_early", 0) == 0);
    plan       = new();
    store      = new();
  endfunction

  virtual function void reset_state();
    rd_q.delete();
    aw_q.delete();
    b_q.delete();
    w_early_d.delete();
    w_early_s.delete();
    w_early_l.delete();
    r_on   = 1'b0;
    b_on   = 1'b0;
    r_prev = null;
  endfunction

  virtual function bit busy();
    return rd_q.size() > 0 || aw_q.size() > 0 || b_q.size() > 0 || r_on || b_on ||
        w_early_d.size() > 0;
  endfunction

  virtual function string status();
    return $sformatf(
        "memory: %0d read bursts, %0d write bursts awaiting W, %0d awaiting B",
        rd_q.size(),
        aw_q.size(),
        b_q.size()
    );
  endfunction

  function void set_cycle(longint c);
    cyc = c;
  endfunction

  // Next R beat: the previous burst again, or a random due burst.
  function dma_axi_burst pick_r();
    dma_axi_burst due[$];
    foreach (rd_q[i]) if (rd_q[i].ready_cycle <= cyc) due.push_back(rd_q[i]);
    if (due.size() == 0) return null;
    if (r_in_order) return due[0];
    if (r_prev != null && !rng.chance(r_switch_pct)) begin
      foreach (due[i]) if (due[i] == r_prev) return r_prev;
    end
    return due[rng.range(0, due.size()-1)];
  endfunction

  virtual function void drive(bit in_reset);
    dma_axi_burst due[$];
    if (in_reset) begin
      vif.arready = 1'b0;
      vif.awready = 1'b0;
      vif.wready  = 1'b0;
      vif.rvalid  = 1'b0;
      vif.bvalid  = 1'b0;
      vif.rid     = '0;
      vif.rdata   = '0;
      vif.rresp   = '0;
      vif.rlast   = 1'b0;
      vif.bid     = '0;
      vif.bresp   = '0;
      return;
    end
    vif.arready = rng.chance(ar_rdy_pct);
    vif.awready = rng.chance(aw_rdy_pct);
    vif.wready  = rng.chance(w_rdy_pct) && (!w_needs_aw || aw_q.size() > 0);
    if (!r_on && !rng.chance(r_gap_pct)) begin
      r_cur = pick_r();
      if (r_cur != null) begin
        r_on = 1'b1;
        r_beat = r_cur.next_beat;
        vif.rid = AXI_ID_W'(r_cur.id);
        vif.rresp = r_cur.resp[r_beat];
        vif.rlast = (r_beat == r_cur.beats - 1);
        vif.rdata = r_cur.resp[r_beat][1] ? rng.beat() :
            store.get_beat(r_cur.addr + longint'(r_beat * KEEP_W));
        if (r_prev != null && r_prev != r_cur && r_prev.next_beat > 0 &&
            r_prev.next_beat < r_prev.beats)
          cov.hit("axi_r_interleaved");
        if (r_prev != null && r_prev != r_cur && r_cur.next_beat == 0 &&
            r_cur.addr_cycle < r_prev.addr_cycle)
          cov.hit("axi_r_out_of_order");
      end
    end
    vif.rvalid = r_on;
    if (!b_on) begin
      foreach (b_q[i]) if (b_q[i].ready_cycle <= cyc) due.push_back(b_q[i]);
      if (due.size() > 0) begin
        b_cur = due[rng.range(0, due.size()-1)];
        b_on  = 1'b1;
        if (b_cur != b_q[0]) cov.hit("axi_b_out_of_order");
        vif.bid   = AXI_ID_W'(b_cur.id);
        vif.bresp = b_cur.resp[0];
      end
    end
    vif.bvalid = b_on;
  endfunction

  // Writes the strobed bytes of one W beat to the burst's next beat address.
  function void take_w(dma_axi_burst b, data_t d, keep_t s, bit last);
    longint unsigned a = b.addr + longint'(b.next_beat * KEEP_W);
    for (int i = 0; i < KEEP_W; i++) if (s[i]) store.set(a + longint'(i), d[8*i+:8]);
    sb.on_w(b, a, d, s);
    void'(check(
        last == (b.next_beat == b.beats - 1),
        $sformatf(
            "%s: wlast %0d on beat %0d", b.str(), last, b.next_beat)
    ));
    b.next_beat++;
    n_w++;
    if (b.next_beat == b.beats) begin
      b.ready_cycle = cyc + longint'(rng.range(wr_lat_min, wr_lat_max));
      b_q.push_back(b);
      void'(aw_q.pop_front());
    end
  endfunction

  virtual function void sample ();
    dma_axi_burst b;
    if (vif.arvalid && vif.arready) begin
      b             = new(1'b0, int'(vif.arid), longint'(vif.araddr), int'(vif.arlen) + 1, cyc);
      b.ready_cycle = cyc + longint'(rng.range(rd_lat_min, rd_lat_max));
      plan.plan(b, rng);
      if (b.any_err) n_rd_err_bursts++;
      sb.on_ar(b);
      rd_q.push_back(b);
      n_ar++;
    end
    if (r_on && vif.rready) begin
      if (r_first_cycle < 0) r_first_cycle = cyc;
      r_last_cycle = cyc;
      r_beats++;
      sb.on_r(r_cur, r_beat, r_cur.resp[r_beat]);
      r_cur.next_beat++;
      n_r++;
      r_prev = r_cur;
      if (r_cur.next_beat == r_cur.beats) begin
        foreach (rd_q[i]) begin
          if (rd_q[i] == r_cur) begin
            rd_q.delete(i);
            break;
          end
        end
      end
      r_on = 1'b0;
    end
    if (vif.awvalid && vif.awready) begin
      b = new(1'b1, int'(vif.awid), longint'(vif.awaddr), int'(vif.awlen) + 1, cyc);
      plan.plan(b, rng);
      if (b.any_err) n_wr_err_bursts++;
      aw_q.push_back(b);
      n_aw++;
      while (w_early_d.size() > 0 && aw_q.size() > 0) begin
        take_w(aw_q[0], w_early_d.pop_front(), w_early_s.pop_front(), w_early_l.pop_front());
      end
    end
    if (vif.wvalid && vif.wready) begin
      if (w_first_cycle < 0) w_first_cycle = cyc;
      w_last_cycle = cyc;
      for (int i = 0; i < KEEP_W; i++) w_bytes += vif.wstrb[i];
      if (aw_q.size() > 0) take_w(aw_q[0], vif.wdata, vif.wstrb, vif.wlast);
      else begin
        w_early_d.push_back(vif.wdata);
        w_early_s.push_back(vif.wstrb);
        w_early_l.push_back(vif.wlast);
        cov.hit("axi_w_before_aw");
      end
    end
    if (b_on && vif.bready) begin
      sb.on_b(b_cur);
      n_b++;
      foreach (b_q[i]) begin
        if (b_q[i] == b_cur) begin
          b_q.delete(i);
          break;
        end
      end
      b_on = 1'b0;
    end
  endfunction

  function string counts();
    return $sformatf(
        {
          "AXI: %0d AR, %0d R beats, %0d AW, %0d W beats, %0d B; error bursts: ",
          "%0d read, %0d write"
        },
        n_ar,
        n_r,
        n_aw,
        n_w,
        n_b,
        n_rd_err_bursts,
        n_wr_err_bursts
    );
  endfunction
endclass
