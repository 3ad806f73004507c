// omr_e2e_send_order: per-queue order behind a Send that waits for its receive WQE
// (+test=send_order). Specification: Responder, PSN classification, Placement and Failures and
// ordering (ACKs leave in packet order, after every earlier packet's fate is known; a receive
// CQE per WQE-consuming message, in MSN order); Architecture, Ordering; Transport format,
// ACK/NAK syndrome.
// Connection 0 is the slow queue: its RQ ring at B is read +rq_lat (2,000) cycles late and its
// receive WQEs sit at a stride of 8 blocks, so each WQE-consuming message waits for a refill
// of its own. +reps (3) times, B posts three receive WQEs and rings its RQ doorbell, then A
// posts on the slow queue, rung together: a Send (S1, 1 to 3 MTUs), +writes (3) Writes (1 to 3
// MTUs each), a Write with immediate (consumes a WQE) and a second Send (S2); the test waits
// for their completions on both sides before the next repetition. +qps (8) other connections
// run Writes and Sends throughout, MAC always ready.
// Checks:
//   * every ACK, NAK or RNR NAK that reaches A for any connection acknowledges only packets
//     whose payload is in B's memory at that time, and the acknowledged PSN never moves back
//     (ack_place_mon): the Writes behind S1 are not covered by an ACK before S1 is placed;
//   * the slow queue's receive CQEs, polled: one per consuming message in RQ order (S1 RECV,
//     the Write with immediate WRITE_IMM_RECV, S2 RECV or RECV_IMM), status 0;
//   * every consuming message's WQE was read from the slow range (hits at least 3 per
//     repetition);
//   * every CQE (both sides, in order per queue) and byte: scoreboard and reference model.
class omr_e2e_send_order extends omr_e2e_send_base;
  int unsigned      n_qps;
  int unsigned      n_reps;
  int unsigned      n_writes;
  int unsigned      rq_lat;
  int unsigned      n_bg_msgs;
  omr_axi_lat_range lr;
  // Receive CQE opcodes expected on the slow queue, in order.
  bit         [7:0] exp_op [$];

  function new(string name, omr_env env);
    super.new(name, env);
    n_qps     = plusarg_int("qps", 8);
    n_reps    = plusarg_int("reps", 3);
    n_writes  = plusarg_int("writes", 3);
    rq_lat    = plusarg_int("rq_lat", 2000);
    n_bg_msgs = plusarg_int("msgs", 12);
    if (n_qps + 1 > omr_tb_cfg_pkg::NUM_QP / 2) n_qps = omr_tb_cfg_pkg::NUM_QP / 2 - 1;
  endfunction

  // The slow queue at a stride of 8 blocks (the default of 16 SGEs), the others at 4.
  virtual function void shape_qps(omr_e2e_conn c);
    for (int s = 0; s < 2; s++) c.qp[s].rq_max_sge = (c.index == 0) ? 16 : 6;
  endfunction

  task slow_rep(omr_e2e_conn v, int unsigned r);
    omr_wqe      w;
    omr_ref_msg  m;
    int unsigned mtu = v.qp[0].mtu();
    int unsigned l1 = rng.range(1, 3 * mtu);
    int unsigned l2 = rng.range(1, 3 * mtu);
    bit          imm2 = rng.chance(50);
    env.wd.set_note($sformatf("slow queue, repetition %0d", r));
    post_recv_for(v, 1, l1, rng.range(1, 3), 1'b1);
    post_recv_for(v, 1, 0, 0, 1'b0);
    post_recv_for(v, 1, l2, rng.range(1, 3), 1'b1);
    ring_rq(v, 1);
    w       = send_wqe(v, 0, 1'b0, l1, rng.range(1, 2), 1'b1);
    w.flags = 8'(1 << `OMR_WQF_SIGNALED);
    post_w(v, w, m);
    exp_op.push_back(`OMR_CQE_OPC_RECV);
    for (int unsigned k = 0; k < n_writes; k++) begin
      w       = write_wqe(v, 0, 1'b0, rng.range(1, 3 * mtu), rng.range(1, 2), 1'b1);
      w.flags = 8'(1 << `OMR_WQF_SIGNALED);
      post_w(v, w, m);
    end
    w       = write_wqe(v, 0, 1'b1, rng.range(1, 2 * mtu), 1, 1'b1);
    w.flags = 8'(1 << `OMR_WQF_SIGNALED);
    post_w(v, w, m);
    exp_op.push_back(`OMR_CQE_OPC_WRITE_IMM_RECV);
    w       = send_wqe(v, 0, imm2, l2, rng.range(1, 2), 1'b1);
    w.flags = 8'(1 << `OMR_WQF_SIGNALED);
    post_w(v, w, m);
    exp_op.push_back(imm2 ? `OMR_CQE_OPC_RECV_IMM : `OMR_CQE_OPC_RECV);
    ring(v, 0);
    wait_conn_idle(v, 0, $sformatf("slow queue, repetition %0d: A's CQEs", r));
  endtask

  // Another connection's messages: Sends and Writes in turn (30% with immediate), a doorbell
  // after each; plan_bg has posted the receive WQEs of the consuming ones in MSN order.
  int unsigned bg_op [int unsigned][$];  // 0 Write, 1 Write imm, 2 Send, 3 Send imm
  int unsigned bg_len[int unsigned][$];

  task plan_bg(omr_e2e_conn c);
    int unsigned mtu = c.qp[0].mtu();
    for (int unsigned k = 0; k < n_bg_msgs; k++) begin
      int unsigned op = ((k % 2 == 0) ? 2 : 0) + (rng.chance(30) ? 1 : 0);
      int unsigned n = rng.range(1, 2 * mtu);
      bg_op[c.index].push_back(op);
      bg_len[c.index].push_back(n);
      if (op >= 2) post_recv_for(c, 1, n, rng.range(1, 6), 1'b1);
      else if (op == 1) post_recv_for(c, 1, 0, 0, 1'b0);
    end
    if (c.recvs[1].size() != 0) ring_rq(c, 1);
  endtask

  task bg_sender(omr_e2e_conn c);
    omr_wqe     w;
    omr_ref_msg m;
    foreach (bg_op[c.index][k]) begin
      int unsigned op = bg_op[c.index][k];
      if (op >= 2) w = send_wqe(c, 0, op == 3, bg_len[c.index][k], rng.range(1, 2), 1'b1);
      else w = write_wqe(c, 0, op == 1, bg_len[c.index][k], rng.range(1, 2), 1'b1);
      w.flags = 8'(1 << `OMR_WQF_SIGNALED);
      post_w(c, w, m);
      ring(c, 0);
      env.wait_core(rng.range(0, 200));
    end
  endtask

  virtual task body();
    omr_cq       cq;
    omr_qp       sq;
    omr_e2e_conn v;
    omr_e2e_conn watch[$];
    omr_cqe      q    [$];
    int unsigned qb;
    int unsigned n_drop;
    string       dline;
    info($sformatf(
         "order behind a waiting Send: slow RQ ring +%0d cycles, %0d repetitions of Send, %0d Writes, Write with immediate, Send; %0d other connections",
         rq_lat, n_reps, n_writes, n_qps));
    max_outstanding = 16;
    setup_eq();
    for (int i = 0; i < 2; i++) begin
      make_cq(i, 0, 12, 1'b1, cq);
      make_cq(i, 1, 12, 1'b1, cq);
    end
    connect(n_qps + 1, -1, 1'b0, 0, 1);
    for (int i = 0; i < 2; i++) make_regions(i, 2, 65536, 2, 1 << 21);
    v  = conns[0];
    sq = v.qp[1];
    lr = env.node[1].mem.add_lat_range(sq.rq_base, sq.rq_base + (64'(1) << sq.rq_log) * 64,
                                       rq_lat, 0);
    watch = conns;
    fork
      ack_place_mon(watch);
      cqe_mon();
    join_none
    for (int unsigned c = 1; c < conns.size(); c++) plan_bg(conns[c]);
    env.enable();
    fork
      begin
        for (int unsigned c = 1; c < conns.size(); c++) begin
          automatic omr_e2e_conn cc = conns[c];
          fork
            bg_sender(cc);
          join_none
        end
        wait fork;
      end
      begin
        for (int unsigned r = 0; r < n_reps; r++) slow_rep(v, r);
      end
    join
    drain_traffic("order behind a waiting Send");
    void'(check(lr.hits >= 3 * n_reps, $sformatf(
                "slow queue: %0d reads of its RQ ring for %0d WQE-consuming messages", lr.hits,
                3 * n_reps)));
    qb = v.qp[1].qid;
    if (polled.exists(qb)) q = polled[qb];
    void'(check(q.size() == exp_op.size() && v.recvs[1].size() == exp_op.size(), $sformatf(
                "slow queue: %0d receive CQEs, %0d receive WQEs posted, %0d consuming messages",
                q.size(), v.recvs[1].size(), exp_op.size())));
    foreach (q[i]) begin
      if (i >= exp_op.size() || i >= v.recvs[1].size()) break;
      void'(check(q[i].wqe_idx == v.recvs[1][i].rq_idx && q[i].status == `OMR_ERR_NONE &&
                      q[i].opcode == exp_op[i], $sformatf(
                  "slow queue: receive CQE %0d: RQ index %0d status 0x%02h opcode %0d, expected index %0d, status 0, opcode %0d",
                  i, q[i].wqe_idx, q[i].status, q[i].opcode, v.recvs[1][i].rq_idx, exp_op[i])));
    end
    rx_drops(1, n_drop, dline);
    info($sformatf("B's RX parser drops %0d:%s", n_drop, dline));
    ack_place_summary();
    finish_e2e();
  endtask
endclass
