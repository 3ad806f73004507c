// omr_e2e_irq_mon: instance A's interrupts against the Completion unit chapter (Moderation and
// interrupts) and the Register map (IRQ_STATUS, IRQ_MASK). It records, in core_clk cycles:
// the completion (write response) of every CQE write into the ring of a CQ it is told of and
// of every event ring entry write; the vector fires (omr_e2e_irq_probe); the level of each
// irq output; the arm doorbells and IRQ_STATUS clears of the interrupt handler
// (omr_irq_handler); the IRQ_MASK writes of the test (set_mask). At the end it judges the
// whole record. A CQE counts toward its vector only if its CQ is armed at the CQE's
// completion, and a fire disarms every CQ that counted under the epoch it ends, at that CQ's
// next CQE; a doorbell arms it again. As an arm doorbell, a CQE's count and a fire are a few
// cycles apart inside the block, events closer than S cycles are taken both ways: a CQE is
// "possibly counted" unless its CQ is surely disarmed (never armed, or it surely counted
// before a fire and no arm followed) and "surely counted" when its CQ was armed S cycles
// before, it cannot have been disarmed since, and no fire of its vector is within S cycles.
// On a vector that fires on every counted CQE (VEC_CNT 0 or 1, no timer) a CQE is also surely
// counted when it is the only CQE completion of the vector's CQs from S cycles before it to S
// after the one fire that follows it within S: that fire needs a counted CQE and can only have
// this one (K1). The record starts at the end of A's first core reset.
// Checks:
//   K1  never before its CQE, never for a disarmed CQ: every fire of vector v has, since the
//       vector's previous fire (less S), at least max(VEC_CNT, 1) possibly counted CQE
//       completions of v's CQs (at least one when VEC_TMR is not zero), or, for the event
//       ring's vector, an event entry completion;
//   K2  the count says: once max(VEC_CNT, 1) surely counted CQEs completed after a fire (plus
//       S), the next fire comes within L cycles of the last of them;
//   K3  the timer says: with VEC_TMR = T not zero, the next fire comes within (T + 1) ticks
//       plus L cycles of the first surely counted CQE, and a fire without enough CQEs for the
//       count comes no sooner than (T - 1) ticks after the first possibly counted one;
//   K4  each event entry completion is followed by a fire of the event ring's vector within L;
//   K5  the level output rises only while the vector's IRQ_STATUS bit may be set (a fire not
//       followed by a clear) and its IRQ_MASK bit may be clear, falls only within D cycles of
//       a clear or a mask write, is high D cycles after a fire unless a clear or mask write is
//       within D cycles of it, and is high D cycles after an unmask of a vector whose status
//       bit is surely set.
class omr_e2e_irq_mon extends omr_component;
  localparam longint unsigned S = 32;
  localparam longint unsigned L = 64;
  localparam longint unsigned D = 8;

  omr_env                    env;
  omr_irq_handler            h;
  int unsigned               vec_cnt       [8];
  int unsigned               vec_tmr       [8];
  int unsigned               tick;
  int                        eq_vec = -1;
  longint unsigned           eq_lo;
  longint unsigned           eq_hi;
  omr_cq                     cqs           [$];
  // Record
  longint unsigned           cqe_done      [int unsigned][$];  // per CQ number
  longint unsigned           ev_done       [$];
  longint unsigned           fires         [8][$];
  longint unsigned           pin_t         [8][$];
  bit                        pin_v         [8][$];
  longint unsigned           mask_t        [$];
  bit              [    7:0] mask_v        [$];
  longint unsigned           t_end;
  longint unsigned           t_start;
  // Judgement per CQE (same order as cqe_done)
  bit                        c_poss        [int unsigned][$];
  bit                        c_sure        [int unsigned][$];
  longint unsigned           c_att         [int unsigned][$];  // fire it surely caused, or 0
  int unsigned               n_fires       [8];
  int unsigned               n_disarmed    [8];
  int unsigned               n_counted     [8];
  bit                        expect_disarmed[8];
  protected omr_channel #(omr_axi_burst) wr_ch;
  protected omr_axi_burst    pend          [$];
  protected int              pend_cq       [$];

  function new(string name, omr_component parent, omr_env env, omr_irq_handler h);
    super.new(name, parent);
    this.env = env;
    this.h   = h;
    wr_ch    = env.node[0].mem.wr_pub.subscribe({name, ".wr"});
    mask_t.push_back(0);
    mask_v.push_back(8'hFF);
  endfunction

  function void add_cq(omr_cq cq);
    cqs.push_back(cq);
    cqe_done[cq.cqn] = {};
  endfunction

  // The test wrote IRQ_MASK = m, its write taken at cycle t.
  function void set_mask(bit [7:0] m, longint unsigned t);
    mask_t.push_back(t);
    mask_v.push_back(m);
  endfunction

  protected function int cq_of(longint unsigned a);
    foreach (cqs[i])
    if (a >= cqs[i].base && a < cqs[i].base + 64'(cqs[i].entries()) * `OMR_CQE_BYTES)
      return int'(cqs[i].cqn);
    if (eq_vec >= 0 && a >= eq_lo && a < eq_hi) return -2;
    return -1;
  endfunction

  virtual task run();
    omr_axi_burst    b;
    bit        [7:0] pin = 8'h00;
    bit        [7:0] now;
    longint unsigned off;
    longint unsigned t;
    // The record starts at the end of A's first core reset: before it the level outputs are
    // not yet driven from reset (random at time 0) and nothing can complete or fire. The
    // outputs are registered levels cleared by the reset, so the record starts from all low.
    do @(posedge env.core.clk); while (env.node[0].rst_vif.core_rst !== 1'b0);
    t_start = env.core.cycle;
    forever begin
      @(posedge env.core.clk);
      t   = env.core.cycle;
      off = t - env.node[0].mem.cycle;
      while (wr_ch.try_get(b)) begin
        int k = cq_of(b.addr);
        if (k == -1) continue;
        pend.push_back(b);
        pend_cq.push_back(k);
      end
      for (int i = pend.size() - 1; i >= 0; i--) begin
        if (pend[i].done_cycle == 0) continue;
        if (pend[i].resp == 0) begin
          if (pend_cq[i] == -2) ev_done.push_back(pend[i].done_cycle + off);
          else cqe_done[pend_cq[i]].push_back(pend[i].done_cycle + off);
        end
        pend.delete(i);
        pend_cq.delete(i);
      end
      while (omr_e2e_irq_probe::fire_cycle.size() != 0) begin
        longint unsigned fc = omr_e2e_irq_probe::fire_cycle.pop_front();
        bit [7:0] fb = omr_e2e_irq_probe::fire_bits.pop_front();
        for (int v = 0; v < 8; v++) if (fb[v]) fires[v].push_back(fc);
      end
      now = env.node[0].fw.axil.vif.irq;
      for (int v = 0; v < 8; v++) begin
        if (now[v] != pin[v]) begin
          pin_t[v].push_back(t);
          pin_v[v].push_back(now[v]);
        end
      end
      pin   = now;
      t_end = t;
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Queries on the record
  // ---------------------------------------------------------------------------------------
  protected function bit fire_in(int unsigned v, longint unsigned lo, longint unsigned hi);
    foreach (fires[v][i]) if (fires[v][i] >= lo && fires[v][i] <= hi) return 1'b1;
    return 1'b0;
  endfunction

  protected function bit clear_in(int unsigned v, longint unsigned lo, longint unsigned hi);
    foreach (h.clear_cycle[v][i])
    if (h.clear_cycle[v][i] >= lo && h.clear_cycle[v][i] <= hi) return 1'b1;
    return 1'b0;
  endfunction

  protected function bit arm_in(int unsigned cqn, longint unsigned lo, longint unsigned hi);
    if (!h.arm_cycle.exists(cqn)) return 1'b0;
    foreach (h.arm_cycle[cqn][i])
    if (h.arm_cycle[cqn][i] >= lo && h.arm_cycle[cqn][i] <= hi) return 1'b1;
    return 1'b0;
  endfunction

  // Mask bit v at cycle t.
  protected function bit mask_at(int unsigned v, longint unsigned t);
    bit m = 1'b1;
    foreach (mask_t[i]) if (mask_t[i] <= t) m = mask_v[i][v];
    return m;
  endfunction

  // Mask bit v constant c over [lo, hi].
  protected function bit mask_const(int unsigned v, longint unsigned lo, longint unsigned hi,
                                    bit c);
    if (mask_at(v, lo) != c) return 1'b0;
    foreach (mask_t[i]) if (mask_t[i] > lo && mask_t[i] <= hi && mask_v[i][v] != c) return 1'b0;
    return 1'b1;
  endfunction

  protected function bit mask_write_in(int unsigned v, longint unsigned lo, longint unsigned hi);
    for (int i = 1; i < mask_t.size(); i++)
    if (mask_t[i] >= lo && mask_t[i] <= hi && mask_v[i][v] != mask_v[i-1][v]) return 1'b1;
    return 1'b0;
  endfunction

  protected function bit level_at(int unsigned v, longint unsigned t);
    bit l = 1'b0;
    foreach (pin_t[v][i]) if (pin_t[v][i] <= t) l = pin_v[v][i];
    return l;
  endfunction

  static function longint unsigned sub0(longint unsigned a, longint unsigned b);
    return (a > b) ? a - b : 0;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Judgement
  // ---------------------------------------------------------------------------------------
  // Completions of CQEs of vector v's CQs in [lo, hi], every CQ, counted or not.
  protected function int unsigned done_in(int unsigned v, longint unsigned lo,
                                          longint unsigned hi);
    int unsigned n = 0;
    foreach (cqs[k]) begin
      if (cqs[k].vec != v) continue;
      foreach (cqe_done[cqs[k].cqn][i])
      if (cqe_done[cqs[k].cqn][i] >= lo && cqe_done[cqs[k].cqn][i] <= hi) n++;
    end
    return n;
  endfunction

  // Fires of vector v in [lo, hi].
  protected function int unsigned fires_in(int unsigned v, longint unsigned lo,
                                           longint unsigned hi);
    int unsigned n = 0;
    foreach (fires[v][i]) if (fires[v][i] >= lo && fires[v][i] <= hi) n++;
    return n;
  endfunction

  // The fire a CQE completed at t surely caused, or 0. On a vector that fires on every counted
  // CQE (VEC_CNT 0 or 1, no timer) a counted CQE is followed by its fire within S, so it is
  // never "surely counted" by the rule above; it is when it is the only CQE completion of the
  // vector's CQs within S before to S after the one fire that follows it within S (and no other
  // fire is in that span): a fire needs a counted CQE (K1 judges that), and this is the only one
  // it can be.
  protected function longint unsigned caused_fire(int unsigned v, longint unsigned t);
    longint unsigned f = 0;
    if (vec_cnt[v] > 1 || vec_tmr[v] != 0 || int'(v) == eq_vec) return 0;
    foreach (fires[v][i]) if (fires[v][i] >= t && fires[v][i] <= t + S) f = fires[v][i];
    if (f == 0 || fires_in(v, sub0(t, S), f + S) != 1 || done_in(v, sub0(t, S), f + S) != 1)
      return 0;
    return f;
  endfunction

  // Possibly and surely counted, per CQE of each CQ, in completion order.
  protected function void classify();
    foreach (cqs[k]) begin
      int unsigned     c = cqs[k].cqn;
      int unsigned     v = cqs[k].vec;
      longint unsigned ts[$];
      ts = cqe_done[c];
      ts.sort();
      cqe_done[c] = ts;
      c_poss[c]   = {};
      c_sure[c]   = {};
      c_att[c]    = {};
      foreach (ts[i]) begin
        longint unsigned t = ts[i];
        longint unsigned arm_hi = h.last_arm(c, t + S);
        longint unsigned arm_lo = h.last_arm(c, sub0(t, S));
        bit              dis = (arm_hi == 0);
        bit              may_dis = (arm_lo == 0);
        for (int j = 0; j < i; j++) begin
          // Surely counted after the last arm, then a fire: surely disarmed now.
          if (c_sure[c][j] && ts[j] >= arm_hi + S && fire_in(v, ts[j] + S, sub0(t, S))) dis = 1;
          // Surely counted by the fire it caused, no arm since, that fire S before: disarmed.
          if (c_att[c][j] != 0 && ts[j] >= arm_hi + S && c_att[c][j] + S <= t) dis = 1;
          // Possibly counted after the last sure arm, then possibly a fire: maybe disarmed.
          if (c_poss[c][j] && ts[j] + S >= arm_lo && fire_in(v, sub0(ts[j], S), t + S))
            may_dis = 1;
        end
        c_poss[c].push_back(!dis);
        c_att[c].push_back(dis ? 0 : caused_fire(v, t));
        c_sure[c].push_back(!may_dis && !fire_in(v, sub0(t, S), t + S));
        if (dis) n_disarmed[v]++;
        if (!may_dis || c_att[c][i] != 0) n_counted[v]++;
      end
    end
  endfunction

  // Completions of v's CQEs in (lo, hi], possibly (sure = 0) or surely (sure = 1) counted.
  protected function void counted_in(int unsigned v, longint unsigned lo, longint unsigned hi,
                                     bit sure, ref longint unsigned ts[$]);
    ts.delete();
    foreach (cqs[k]) begin
      if (cqs[k].vec != v) continue;
      foreach (cqe_done[cqs[k].cqn][i]) begin
        longint unsigned t = cqe_done[cqs[k].cqn][i];
        if (t <= lo || t > hi) continue;
        if (sure ? c_sure[cqs[k].cqn][i] : c_poss[cqs[k].cqn][i]) ts.push_back(t);
      end
    end
    ts.sort();
  endfunction

  protected function void judge_vector(int unsigned v);
    longint unsigned f_prev = 0;
    int unsigned     need = (vec_cnt[v] == 0) ? 1 : vec_cnt[v];
    longint unsigned ts  [$];
    longint unsigned ev  [$];
    longint unsigned nxt;
    bit              has_next;
    fires[v].sort();
    n_fires[v] = fires[v].size();
    for (int k = 0; k <= fires[v].size(); k++) begin
      has_next = k < fires[v].size();
      nxt      = has_next ? fires[v][k] : t_end;
      // K1 at fire k
      if (has_next) begin
        counted_in(v, sub0(f_prev, S), nxt, 1'b0, ts);
        ev.delete();
        foreach (ev_done[i]) if (ev_done[i] > sub0(f_prev, S) && ev_done[i] <= nxt) ev.push_back(ev_done[i]);
        if (!(int'(v) == eq_vec && ev.size() != 0)) begin
          void'(check(ts.size() >= ((vec_tmr[v] != 0) ? 1 : need), $sformatf(
                      {
                        "K1 vector %0d fire at cycle %0d: %0d CQEs of armed CQs completed since ",
                        "the previous fire (cycle %0d), at least %0d needed"
                      },
                      v,
                      nxt,
                      ts.size(),
                      f_prev,
                      (vec_tmr[v] != 0) ? 1 : need
                      )));
          // K3, lower bound: a fire the count does not explain is the timer's.
          if (vec_tmr[v] != 0 && ts.size() != 0 && ts.size() < need)
            void'(check(nxt + S >= ts[0] + 64'(vec_tmr[v] - 1) * 64'(tick), $sformatf(
                        "K3 vector %0d fire at cycle %0d: %0d ticks of %0d cycles after its first CQE (cycle %0d), VEC_TMR %0d",
                        v,
                        nxt,
                        (nxt - ts[0]) / 64'(tick),
                        tick,
                        ts[0],
                        vec_tmr[v]
                        )));
        end
      end
      // K2 and K3 upper bounds over (f_prev + S, next fire]
      counted_in(v, f_prev + S, nxt, 1'b1, ts);
      if (ts.size() >= need)
        void'(check(has_next && nxt <= ts[need-1] + L, $sformatf(
                    "K2 vector %0d: %0d surely counted CQEs by cycle %0d after the fire at %0d, next fire %s",
                    v,
                    need,
                    ts[need-1],
                    f_prev,
                    has_next ? $sformatf("at %0d", nxt) : "none"
                    )));
      if (vec_tmr[v] != 0 && ts.size() != 0 && ts[0] + 64'(vec_tmr[v] + 1) * 64'(tick) + L < t_end)
        void'(check(has_next && nxt <= ts[0] + 64'(vec_tmr[v] + 1) * 64'(tick) + L, $sformatf(
                    "K3 vector %0d: first surely counted CQE at cycle %0d, VEC_TMR %0d ticks, next fire %s",
                    v,
                    ts[0],
                    vec_tmr[v],
                    has_next ? $sformatf("at %0d", nxt) : "none"
                    )));
      if (has_next) f_prev = nxt;
    end
  endfunction

  protected function void judge_events();
    foreach (ev_done[i])
    void'(check(eq_vec >= 0 && fire_in(eq_vec, ev_done[i], ev_done[i] + L), $sformatf(
                "K4 event entry written at cycle %0d: fire of the event ring's vector %0d within %0d cycles",
                ev_done[i],
                eq_vec,
                L
                )));
  endfunction

  protected function void judge_pins(int unsigned v);
    longint unsigned t;
    bit              ok;
    foreach (pin_t[v][i]) begin
      t = pin_t[v][i];
      if (pin_v[v][i]) begin
        // A fire not followed by a clear (more than D later), and the mask possibly clear.
        ok = 1'b0;
        foreach (fires[v][k])
        if (fires[v][k] <= t && !clear_in(v, fires[v][k] + D, sub0(t, D))) ok = 1'b1;
        void'(check(ok && !mask_const(v, sub0(t, D), t, 1'b1), $sformatf(
                    "K5 irq[%0d] rose at cycle %0d: status possibly set %0d, masked throughout %0d",
                    v,
                    t,
                    ok,
                    mask_const(
                        v, sub0(t, D), t, 1'b1
                    )
                    )));
      end else begin
        void'(check(clear_in(v, sub0(t, D), t) || mask_write_in(v, sub0(t, D), t), $sformatf(
                    "K5 irq[%0d] fell at cycle %0d without a clear or mask write within %0d cycles",
                    v,
                    t,
                    D
                    )));
      end
    end
    foreach (fires[v][k]) begin
      t = fires[v][k];
      if (t + D > t_end) continue;
      if (clear_in(v, sub0(t, D), t + D) || !mask_const(v, sub0(t, D), t + D, 1'b0)) continue;
      void'(check(level_at(v, t + D), $sformatf(
                  "K5 irq[%0d]: high %0d cycles after the fire at cycle %0d (unmasked)", v, D, t)));
    end
    for (int i = 1; i < mask_t.size(); i++) begin
      t = mask_t[i];
      if (!(mask_v[i-1][v] && !mask_v[i][v]) || t + D > t_end) continue;
      ok = 1'b0;
      foreach (fires[v][k]) if (fires[v][k] + D <= t && !clear_in(v, sub0(fires[v][k], D), t + D)) ok = 1'b1;
      if (ok)
        void'(check(level_at(v, t + D), $sformatf(
                    "K5 irq[%0d]: high %0d cycles after its unmask at cycle %0d (status set)",
                    v, D, t)));
    end
  endfunction

  virtual function void end_check();
    classify();
    for (int v = 0; v < 8; v++) judge_vector(v);
    judge_events();
    for (int v = 0; v < 8; v++) judge_pins(v);
    for (int v = 0; v < 8; v++)
    if (expect_disarmed[v])
      void'(check(n_disarmed[v] != 0, $sformatf(
                  "vector %0d: CQEs of surely disarmed CQs came (the lazy disarm was exercised)", v
                  )));
    info($sformatf("record from cycle %0d (end of reset) to %0d", t_start, t_end));
    for (int v = 0; v < 8; v++)
    info($sformatf(
         "vector %0d (VEC_CNT %0d, VEC_TMR %0d): %0d fires, %0d taken, CQEs surely counted %0d, of disarmed CQs %0d",
         v,
         vec_cnt[v],
         vec_tmr[v],
         n_fires[v],
         h.n_taken[v],
         n_counted[v],
         n_disarmed[v]
         ));
  endfunction
endclass
