// omr_e2e_dbg_wheel: timer-wheel slot and entry reads through the debug window under traffic
// (Observability chapter, Debug window: target 6 a slot, word 0 [15] list not empty, [14:0]
// its head; target 7 an entry kind x NUM_QP + queue, word 0 [15] next valid, [14:0] next,
// word 1 [31] kind, [23:0] queue; DBG_INFO[15:0] the wheel's tick count; Reading the wheel).
// +wq connections (default 4) have their ACKs held by a link gate, so their requesters keep
// packets outstanding and the retransmit timer armed (RETRY_LIM 7: no limit; TIMEOUT
// +timeout ticks, default 40, below TIMER_SLOTS); +bg connections (default 8) run Writes
// (without immediate: B posts no receive WQE) meanwhile. Per round and held connection (the Requester retransmission chapter,
// Retransmit timer: a queue is linked, TMR_QUEUED set, in slot TMR_DEADLINE mod TIMER_SLOTS
// when its deadline is 1 to TIMER_SLOTS - 1 ticks ahead; re-arms do not move the link):
//   * its context line through the window (target 0): TMR_ARMED, TMR_QUEUED, TMR_DEADLINE;
//   * with TMR_QUEUED set, slot TMR_DEADLINE mod TIMER_SLOTS (target 6) and its list walked
//     entry by entry (target 7, at most 64 entries): every entry read names itself in word 1,
//     and the queue's retransmit entry (kind 0) must be in the list, unless the context read
//     again after the walk shows another deadline or the tick count reached the deadline
//     during the walk (the list may change between reads: then the round is retried, and
//     counted);
//   * the slot of the current tick (DBG_INFO of the answer before) reads empty when the
//     answer's tick count is still that tick.
// The rounds repeat until every held connection was found linked at least twice, at most
// +rounds (default 12). Then the gates are released and the traffic drains, every CQE and
// byte checked by the scoreboard against the reference model (a held ACK is an ACK delayed).
// Each read must answer within the chapter's bounds (targets 6 and 7: 8 cycles; 0: no bound
// for a miss, the test allows 2,000): a status read issued later than the bound after the
// command write must not see busy. Index range: slot TIMER_SLOTS, entry 2 x NUM_QP and
// descriptor cell DESC_CELLS each answer DBG_STATUS[2] and [1] with DBG_DATA zero.
class omr_e2e_dbg_wheel extends omr_e2e_base;
`ifdef CFG_BOOT
  localparam int unsigned TIMER_SLOTS = 64;
`else
  localparam int unsigned TIMER_SLOTS = 1024;
`endif
  localparam int unsigned WHEEL_BOUND = 8;
  localparam int unsigned CTX_LIMIT = 2000;

  int unsigned n_wq;
  int unsigned n_bgq;
  int unsigned n_msgs;
  int unsigned timeout;
  int unsigned max_rounds;
  int unsigned found     [int unsigned];
  int unsigned n_retry;
  int unsigned n_empty_checked;
  int unsigned n_entries;
  bit          running;

  function new(string name, omr_env env);
    super.new(name, env);
    n_wq       = plusarg_int("wq", 4);
    n_bgq      = plusarg_int("bg", 8);
    n_msgs     = plusarg_int("msgs", 8);
    timeout    = plusarg_int("timeout", 40);
    max_rounds = plusarg_int("rounds", 12);
  endfunction

  task wread(int unsigned target, int unsigned index, int unsigned bound, string what,
             output bit [31:0] data[32], output bit [31:0] info, output bit ok);
    bit          [31:0] st;
    int unsigned        busy_after;
    env.node[0].fw.win_read(target, index, 4 * bound + 64, data, info, st, busy_after, ok);
    ok = ok && !st[1];
    void'(check(ok && busy_after <= bound, $sformatf(
                "%s: window target %0d index 0x%0h answered without error (DBG_STATUS 0x%08h), still busy %0d cycles after the command (bound %0d)",
                what,
                target,
                index,
                st,
                busy_after,
                bound
                )));
  endtask

  task range_check(int unsigned target, int unsigned index, string what);
    bit          [31:0] data       [32];
    bit          [31:0] info;
    bit          [31:0] st;
    int unsigned        busy_after;
    bit                 ok;
    bit                 zero = 1'b1;
    env.node[0].fw.win_read(target, index, 200, data, info, st, busy_after, ok);
    foreach (data[i]) if (data[i] != 0) zero = 1'b0;
    void'(check(ok && st[2] && st[1] && zero && info == 0, $sformatf(
                "%s: index outside the target answers DBG_STATUS[2] and [1] with zero data (DBG_STATUS 0x%08h, data %0s, DBG_INFO 0x%08h)",
                what,
                st,
                zero ? "zero" : "not zero",
                info
                )));
  endtask

  task bg_sender(omr_e2e_conn c);
    omr_wqe     w;
    omr_ref_msg m;
    for (int unsigned k = 0; k < n_msgs; k++) begin
      // No immediate: B posts no receive WQE, and a Write with immediate takes one (it would
      // be answered with RNR NAKs for ever). The draw that chose one is kept, so the rest of
      // the random sequence is unchanged.
      void'(rng.chance(30));
      w = write_wqe(c, 0, 1'b0, rng.range(1, 3 * c.qp[0].mtu()), rng.range(1, 3), 1'b1);
      w.flags |= 8'(1 << `OMR_WQF_SIGNALED);
      post(c, 0, w, 1'b0, m);
      ring(c, 0);
      env.wait_core(rng.range(100, 2000));
    end
  endtask

  // One round on queue q of A: 1 found, 0 not linked (a check failed), -1 retry.
  task probe(int unsigned q, output int res);
    bit          [                31:0] data            [32];
    bit          [                31:0] info;
    bit                                 ok;
    bit          [`OMR_CTX_LINE_W-1:0] l;
    bit          [                15:0] dl;
    bit          [                15:0] dl2;
    bit          [                15:0] now;
    bit          [                15:0] e;
    bit                                 has;
    bit                                 hit = 1'b0;
    int unsigned                        s;
    string                              what = $sformatf("A queue %0d", q);
    res = -1;
    wread(0, q, CTX_LIMIT, {what, " context"}, data, info, ok);
    if (!ok) return;
    foreach (data[i]) l[32*i+:32] = data[i];
    if (!l[`OMR_CX_TMR_QUEUED]) return;
    dl = l[`OMR_CX_TMR_DEADLINE+:16];
    s  = 32'(dl) % TIMER_SLOTS;
    wread(6, s, WHEEL_BOUND, {what, " slot"}, data, info, ok);
    if (!ok) return;
    has = data[0][15];
    e   = {1'b0, data[0][14:0]};
    now = info[15:0];
    for (int k = 0; has && k < 64; k++) begin
      int unsigned ent = 32'(e);
      wread(7, ent, WHEEL_BOUND, {what, " entry"}, data, info, ok);
      if (!ok) return;
      n_entries++;
      void'(check(
          data[1][31] == (ent >= omr_tb_cfg_pkg::NUM_QP) &&
          data[1][23:0] == 24'(ent % omr_tb_cfg_pkg::NUM_QP),
          $sformatf(
              "%s: wheel entry %0d reads kind %0d queue %0d, itself expected",
              what,
              ent,
              data[1][31],
              data[1][23:0]
          )
      ));
      if (ent == q) hit = 1'b1;
      has = data[0][15];
      e   = {1'b0, data[0][14:0]};
      now = info[15:0];
    end
    if (hit) begin
      res = 1;
      return;
    end
    wread(0, q, CTX_LIMIT, {what, " context after the walk"}, data, info, ok);
    if (!ok) return;
    foreach (data[i]) l[32*i+:32] = data[i];
    dl2 = l[`OMR_CX_TMR_DEADLINE+:16];
    // The deadline still ahead of the last tick count seen, and unchanged: the link must be there.
    if (l[`OMR_CX_TMR_QUEUED] && dl2 == dl && 16'(dl - now) >= 1 &&
        32'(16'(dl - now)) < TIMER_SLOTS) begin
      void'(check(1'b0, $sformatf(
                  "%s: TMR_QUEUED set, deadline %0d (tick %0d), not in the list of slot %0d",
                  what,
                  dl,
                  now,
                  s
                  )));
      res = 0;
    end
  endtask

  // The slot of the current tick reads empty while the tick count stays.
  task current_slot_empty();
    bit [31:0] data[32];
    bit [31:0] info;
    bit [31:0] info2;
    bit        ok;
    wread(6, 0, WHEEL_BOUND, "slot 0", data, info, ok);
    if (!ok) return;
    wread(6, 32'(info[15:0]) % TIMER_SLOTS, WHEEL_BOUND, "slot of the current tick", data, info2, ok
          );
    if (!ok || info2[15:0] != info[15:0]) return;
    n_empty_checked++;
    void'(check(!data[0][15], $sformatf(
                "wheel slot %0d of the current tick %0d reads a list (head %0d)",
                32'(info[15:0]) % TIMER_SLOTS,
                info[15:0],
                data[0][14:0]
                )));
  endtask

  virtual task body();
    omr_cq         cq;
    omr_e2e_conn   wc    [$];
    int            gates [$];
    omr_wqe        w;
    omr_ref_msg    m;
    int            res;
    int unsigned   rounds = 0;
    bit            all;
    info($sformatf("timer-wheel debug reads: %0d held connections beside %0d others", n_wq, n_bgq));
    setup_eq();
    for (int i = 0; i < 2; i++) begin
      make_cq(i, 0, 12, 1'b1, cq);
      make_cq(i, 1, 12, 1'b1, cq);
    end
    connect(n_wq + n_bgq, -1, 1'b0, 0, 1);
    for (int i = 0; i < int'(n_wq); i++) begin
      wc.push_back(conns[i]);
      conns[i].qp[0].timeout = 16'(timeout);
      env.node[0].fw.create_qp(conns[i].qp[0]);
      found[conns[i].qp[0].qid] = 0;
    end
    make_regions(0, 2, 65536, 0, 0);
    make_regions(1, 0, 0, 2, 1 << 20);
    env.enable();
    range_check(6, TIMER_SLOTS, "timer-wheel slot TIMER_SLOTS");
    range_check(7, 2 * omr_tb_cfg_pkg::NUM_QP, "timer-wheel entry 2 x NUM_QP");
    range_check(2, omr_tb_cfg_pkg::DESC_CELLS, "SQ descriptor cell DESC_CELLS");
    foreach (wc[i]) begin
      gates.push_back(env.link.add_gate(1, int'(wc[i].qp[0].qid), omr_link_model::DROP_ACK));
      w = write_wqe(wc[i], 0, 1'b0, 3 * wc[i].qp[0].mtu(), 2, 1'b1);
      w.flags |= 8'(1 << `OMR_WQF_SIGNALED);
      post(wc[i], 0, w, 1'b0, m);
      ring(wc[i], 0);
    end
    running = 1'b1;
    fork
      begin
        for (int c = int'(n_wq); c < conns.size(); c++) begin
          automatic omr_e2e_conn cc = conns[c];
          fork
            bg_sender(cc);
          join_none
        end
        wait fork;
      end
      begin
        env.wd.set_note("timer-wheel reads");
        do begin
          rounds++;
          foreach (wc[i]) begin
            probe(wc[i].qp[0].qid, res);
            if (res == 1) found[wc[i].qp[0].qid]++;
            if (res < 0) n_retry++;
          end
          current_slot_empty();
          all = 1'b1;
          foreach (found[q]) if (found[q] < 2) all = 1'b0;
          env.wait_core(500);
        end while (!all && rounds < max_rounds);
        foreach (wc[i]) begin
          env.link.end_drop(gates[i]);
          env.link.release_gate(gates[i]);
        end
      end
    join
    drain_traffic("timer-wheel debug reads");
    info($sformatf(
         "timer-wheel reads: %0d rounds, %0d entries read, %0d retried, %0d current-slot checks",
         rounds,
         n_entries,
         n_retry,
         n_empty_checked
         ));
    foreach (found[q])
      void'(check(found[q] >= 2, $sformatf(
                  "A queue %0d found linked in its deadline's slot %0d times, at least 2 expected",
                  q,
                  found[q]
                  )));
    finish_e2e();
  endtask
endclass
