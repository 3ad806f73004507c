// omr_e2e_ack_expiry: an ACK arriving in the cycle its retransmit timer fires (+test=ack_expiry;
// the requirements' corner case; Requester retransmission, ACK in the cycle its timer fires).
// One connection, TIMEOUT = +timeout ticks [8]; a series of one-packet Writes. For each, a
// link gate holds B's ACK; omr_tb_retx_probe gives the deadline tick of A's retransmit entry
// and the cycle of each timer tick, and the ACK is released so that its descriptor reaches
// A's requester retransmission in the cycle the wheel offers the expiry:
//   * Write 0 calibrates: the ACK is held until the expiry is offered (the expiry's offset
//     from its tick, E - T), then released (the RX latency L from the release to the ACK
//     descriptor at the unit);
//   * Write k >= 1 releases its ACK at T + (E - T) + delta - L, T the expiry's tick predicted
//     from the tick period, delta sweeping -4..+4 cycles (the clock crossing moves L by a cycle
//     or two).
// Checks: the probe counted at least one cycle in which both were offered for the queue (the
// case was hit; printed as MEASURE ack_at_expiry_hits_<config>); every Write completes once
// with correct data (model and scoreboard: a second retirement would be a second CQE); the
// bound checker's a_tmo_no_deq (an expiry never retires a record) holds throughout; the
// chapter's outcome: either nothing was resent, or the resent packet was answered by B as a
// duplicate (an ACK of the same PSN), which the scoreboard's frame checks accept.
// Each Write's drain keeps no quiet period of its own: the wait of two timeouts after it (so
// that the Write's retransmit entry has fired before the next Write) is the quiet period, and
// the last Write's is the end of traffic.
// Plusargs: +writes=N [19]; +timeout=N [8].
class omr_e2e_ack_expiry extends omr_e2e_base;
  int unsigned n_writes;
  int unsigned timeout;

  function new(string name, omr_env env);
    super.new(name, env);
    n_writes = plusarg_int("writes", 19);
    timeout  = plusarg_int("timeout", 8);
    if (n_writes < 2) n_writes = 2;
  endfunction

  virtual task body();
    omr_cq           cq;
    omr_e2e_conn     c0;
    omr_wqe          w;
    omr_ref_msg      m;
    int unsigned     tick = env.node[0].fw.tick;
    int unsigned     qa;
    int              g;
    longint unsigned t0;
    longint unsigned t_arm;
    longint unsigned t_rel;
    longint unsigned t_exp;
    longint unsigned off_e = 0;
    longint unsigned lat = 0;
    longint unsigned t_pred;
    int unsigned     dl;
    int unsigned     n_missed = 0;
    int unsigned     hits;
    int              delta;
    info($sformatf(
         "ACK at expiry: %0d one-packet Writes, TIMEOUT %0d ticks of %0d cycles",
         n_writes,
         timeout,
         tick
         ));
    setup_eq();
    for (int i = 0; i < 2; i++) begin
      make_cq(i, 0, 10, 1'b1, cq);
      make_cq(i, 1, 10, 1'b1, cq);
    end
    connect(1, int'(`OMR_MTU_1024), 1'b0, 0, 1);
    c0               = conns[0];
    qa               = c0.qp[0].qid;
    c0.qp[0].timeout = 16'(timeout);
    env.node[0].fw.create_qp(c0.qp[0]);
    for (int i = 0; i < 2; i++) make_regions(i, 1, 65536, 1, 1 << 20);
    env.wd.set_note("enabling");
    env.enable();
    settle_cycles = 0;
    for (int k = 0; k < int'(n_writes); k++) begin
      env.wd.set_note($sformatf("ACK at expiry: Write %0d", k));
      g  = env.link.add_gate(1, int'(qa), omr_link_model::DROP_ACK, -1, 0, 1);
      t0 = env.core.cycle;
      w  = write_wqe(c0, 0, 1'b0, 200, 1, 1'b0);
      w.flags |= 8'(1 << `OMR_WQF_SIGNALED);
      post(c0, 0, w, 1'b0, m);
      ring(c0, 0);
      // The retransmit entry's link for this Write (a stale entry of the previous Write has
      // fired by now: each Write waits past its deadline).
      wait_probe_arm(qa, t0, t_arm, dl);
      if (k == 0) begin
        // Calibration: the expiry's offset from its tick, then the RX latency of the ACK.
        wait_probe_exp(qa, t_arm, t_exp);
        off_e = t_exp - omr_retx_probe_data::tick_cycle;
        wait_gate(g);
        t_rel = env.core.cycle;
        env.link.release_gate(g);
        wait_probe_ack(qa, t_rel, lat);
        lat = lat - t_rel;
        info($sformatf(
             "calibration: expiry %0d cycles after its tick, ACK latency %0d cycles", off_e, lat));
      end else begin
        delta = (k - 1) % 9 - 4;
        wait_gate(g);
        // Away from a tick, so that the wheel's tick count already includes the last tick.
        while (env.core.cycle < omr_retx_probe_data::tick_cycle + 8) @(posedge env.core.clk);
        // The expiry's tick: the deadline's, counted on from the last tick seen.
        t_pred = omr_retx_probe_data::tick_cycle + 64'(tick) * 64'(16'(16'(dl) -
                 16'(omr_retx_probe_data::now_tick)));
        t_pred = t_pred + off_e + 64'(longint'(delta)) - lat;
        if (t_pred <= env.core.cycle) begin
          n_missed++;
          info($sformatf("Write %0d: release time %0d already past", k, t_pred));
        end else begin
          while (env.core.cycle < t_pred) @(posedge env.core.clk);
        end
        env.link.release_gate(g);
      end
      drain_traffic($sformatf("ACK at expiry: Write %0d", k));
      // Past this Write's deadline, so its entry has fired before the next Write.
      env.wait_core(2 * timeout * tick);
      env.link.end_drop(g);
    end
    hits = omr_retx_probe_data::together(qa);
    info($sformatf(
         {
           "ACK descriptor and expiry offered in the same cycle: %0d times (%0d of %0d releases ",
           "late)"
         },
         hits,
         n_missed,
         n_writes - 1
         ));
    omr_report::measure($sformatf("ack_at_expiry_hits_%s", omr_tb_cfg_pkg::CFG_NAME), real'(hits),
                        "cycles");
    void'(check(
        hits > 0, "an ACK descriptor reached the unit in the cycle its expiry was offered"
    ));
    check_outcome(c0);
    finish_e2e();
  endtask

  // The first link of queue q's retransmit entry after cycle t0: its cycle and deadline.
  task wait_probe_arm(int unsigned q, longint unsigned t0, output longint unsigned t,
                      output int unsigned dl);
    int unsigned n = 0;
    while (omr_retx_probe_data::get(
        omr_retx_probe_data::arm_cycle, q
    ) <= t0 && n < 200000) begin
      @(posedge env.core.clk);
      n++;
    end
    void'(check(n < 200000, $sformatf("queue %0d's retransmit entry linked", q)));
    t  = omr_retx_probe_data::get(omr_retx_probe_data::arm_cycle, q);
    dl = omr_retx_probe_data::arm_dl[q];
  endtask

  // The first expiry of queue q's retransmit entry after cycle t0.
  task wait_probe_exp(int unsigned q, longint unsigned t0, output longint unsigned t);
    int unsigned n = 0;
    while (omr_retx_probe_data::get(
        omr_retx_probe_data::exp_cycle, q
    ) <= t0 && n < 200000) begin
      @(posedge env.core.clk);
      n++;
    end
    void'(check(n < 200000, $sformatf("queue %0d's retransmit entry expired", q)));
    t = omr_retx_probe_data::get(omr_retx_probe_data::exp_cycle, q);
  endtask

  // The first ACK descriptor of queue q offered to the unit after cycle t0.
  task wait_probe_ack(int unsigned q, longint unsigned t0, output longint unsigned t);
    int unsigned n = 0;
    while (omr_retx_probe_data::get(
        omr_retx_probe_data::ack_cycle, q
    ) <= t0 && n < 200000) begin
      @(posedge env.core.clk);
      n++;
    end
    void'(check(n < 200000, $sformatf("an ACK of queue %0d reached the unit", q)));
    t = omr_retx_probe_data::get(omr_retx_probe_data::ack_cycle, q);
  endtask

  // The chapter's outcome per Write (one PSN each): sent once (nothing resent), or twice, the
  // second copy answered by B as a duplicate (an ACK of that PSN after it); never more.
  function void check_outcome(omr_e2e_conn c);
    omr_frame        fa           [$];
    omr_frame        fb           [$];
    omr_pkt          p;
    int unsigned     n            [bit [23:0]];
    longint unsigned t2           [bit [23:0]];
    bit              acked        [bit [23:0]];
    int unsigned     n_resent = 0;
    drain(tx[0], fa);
    drain(tx[1], fb);
    foreach (fa[i]) begin
      p = omr_wire::parse(fa[i].data);
      if (!p.is_transport || p.opcode == `OMR_OPC_ACK || p.dqpn != 32'(c.qp[1].qid)) continue;
      if (!n.exists(p.psn[23:0])) n[p.psn[23:0]] = 0;
      n[p.psn[23:0]]++;
      if (n[p.psn[23:0]] == 2) t2[p.psn[23:0]] = fa[i].first_cycle;
    end
    foreach (fb[i]) begin
      p = omr_wire::parse(fb[i].data);
      if (!p.is_transport || p.opcode != `OMR_OPC_ACK || p.dqpn != 32'(c.qp[0].qid) ||
          p.syndrome != `OMR_SYN_ACK || !t2.exists(
              p.psn[23:0]
          ))
        continue;
      if (fb[i].first_cycle > t2[p.psn[23:0]]) acked[p.psn[23:0]] = 1'b1;
    end
    foreach (n[q]) begin
      void'(check(
          n[q] <= 2, $sformatf("PSN 0x%06h sent %0d times, at most twice expected", q, n[q])
      ));
      if (n[q] == 2) begin
        n_resent++;
        void'(check(
            acked.exists(q), $sformatf("PSN 0x%06h resent and not answered by B as a duplicate", q)
        ));
      end
    end
    info($sformatf(
         "%0d of %0d Writes resent by their timer (the rest not resent)", n_resent, n.size()));
  endfunction

  // Until gate g holds B's ACK.
  task wait_gate(int g);
    int unsigned n = 0;
    while (env.link.gate_held(
        g
    ) == 0 && n < 200000) begin
      @(posedge env.core.clk);
      n++;
    end
    void'(check(n < 200000, "B's ACK held by the link gate"));
  endtask
endclass
