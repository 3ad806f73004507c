// omr_e2e_recreate_refill: a QP broken by a context write-back error is re-created while its
// old descriptor cell still holds WQEs of the old SQ ring and a refill of that ring is in
// flight (Integration guide, Re-creating a broken QP; Descriptor cache, Requests and Refill
// engine). On connection 0 of A (+bg background connections, default 16, on A's CQ 0 and B's
// CQ 1 throughout):
//   1. two signaled single-block Writes, their first blocks pushed (the idle cell is claimed
//      by the first push and takes the second: the cell holds SQ blocks 0 and 1), then
//      DESC_SLOTS more single-block Writes in DRAM only, which the reference model is not told
//      of (their destination areas at B are tracked as bytes that must not change), and one
//      doorbell for all; the memory model delays every read of those later SQ blocks by
//      +refill_delay cycles (default (TIMER_SLOTS + 16) x TICK + 20,000), so the refill that
//      the segmenter's requests of blocks 0 and 1 start (below SQ_THRESH blocks ahead) stays in
//      flight;
//   2. once the two Writes completed, the first write of the QP's context line is answered
//      with SLVERR and QP_CMD FLUSH forces the write-back: the QP broken event
//      (OMR_ERR_CTX_WB);
//   3. firmware re-creates both QPs of the connection (omr_e2e_err_base::reset_conn: RX off,
//      requester drain, TIMER_SLOTS + 16 ticks, new context and rings from index 0, INVAL,
//      scheduler entry, ACCEPT), checked to end before the delayed refill can return;
//   4. six Writes and Sends on the re-created QPs (some pushed), rung in two batches, and a
//      wait for them; then, after the delayed refill has returned, three more.
// Expected: no frame of A carries another WQE's fields (the frame checker: every frame is a
// packet of a message the model knows, on its PSN, with that message's fields; none of the
// old ring's later WQEs is ever sent, as the context they would need is gone), nothing is
// placed in the old WQEs' destination areas, every message on the re-created QPs completes
// as on a new connection, the background connections' CQEs and bytes are as without the
// fault, and every QP is READY at the end. +tick=N sets TICK (the enclosure-100g line uses 20
// so that the wait of step 3 is short) and +qp_timeout=N every requester's TIMEOUT in ticks.
class omr_e2e_recreate_refill extends omr_e2e_err_base;
  int unsigned tick;
  int unsigned qp_timeout;
  int unsigned refill_delay;

  function new(string name, omr_env env);
    super.new(name, env);
    tick         = plusarg_int("tick", 400);
    qp_timeout   = plusarg_int("qp_timeout", 64);
    refill_delay = plusarg_int("refill_delay", (omr_tb_cfg_pkg::TIMER_SLOTS + 16) * tick + 20000);
  endfunction

  virtual function void configure();
    super.configure();
    for (int i = 0; i < 2; i++) env.node[i].fw.tick = 32'(tick);
  endfunction

  // The requesters' TIMEOUT of connection c, rewritten by the creation sequence again (before
  // any WQE is posted on it).
  task set_timeout(omr_e2e_conn c);
    for (int s = 0; s < 2; s++) begin
      c.qp[s].timeout = 16'(qp_timeout);
      env.node[s].fw.create_qp(c.qp[s]);
    end
  endtask

  protected task batch(omr_e2e_conn v, int unsigned n);
    omr_wqe      w;
    omr_ref_msg  m;
    int unsigned len;
    for (int unsigned k = 0; k < n; k++) begin
      len = rng.range(1, 3 * v.qp[0].mtu());
      if (k % 3 == 1) begin
        post_recv_for(v, 1, len, 2, 1'b1);
        ring_rq(v, 1);
        w = send_wqe(v, 0, k % 2 == 0, len, 2, 1'b1);
      end else begin
        w = write_wqe(v, 0, 1'b0, len, 1, 1'b1);
      end
      w.flags = 8'(1 << `OMR_WQF_SIGNALED);
      post(v, 0, w, k == 0, m);
    end
    ring(v, 0);
  endtask

  protected task victim(omr_e2e_conn v);
    omr_fw_agent            fa = env.node[0].fw;
    omr_axi_err_range       r;
    omr_axi_lat_range       lr;
    omr_wqe                 w;
    omr_ref_msg             m;
    bit              [15:0] idx;
    bit              [31:0] push0;
    bit              [31:0] push1;
    int unsigned            n_old = omr_tb_cfg_pkg::DESC_SLOTS;
    longint unsigned        a = fa.ctx_base + 64'(v.qp[0].qid) * `OMR_CTX_BYTES;
    longint unsigned        lo;
    longint unsigned        hi;
    fa.rd(`OMR_RB_DESC | 24'h088, push0);
    for (int k = 0; k < 2; k++) begin
      w       = write_wqe(v, 0, 1'b0, rng.range(1, v.qp[0].mtu()), 1, 1'b1);
      w.flags = 8'(1 << `OMR_WQF_SIGNALED);
      post(v, 0, w, 1'b1, m);
    end
    fa.rd(`OMR_RB_DESC | 24'h088, push1);
    void'(check(push1 - push0 == 2, $sformatf(
                "the two pushed blocks installed in the victim's cell (PUSH_OK moved by %0d)",
                push1 - push0
                )));
    lo = v.qp[0].sq_block_addr(v.qp[0].sq_pi);
    for (int unsigned k = 0; k < n_old; k++) begin
      w       = write_wqe(v, 0, 1'b0, rng.range(1, v.qp[0].mtu()), 1, 1'b1);
      w.flags = 8'(1 << `OMR_WQF_SIGNALED);
      fa.post_send(v.qp[0], w, 1'b0, idx);
      info($sformatf("old WQE at SQ index %0d, unknown to the model: never to be sent", idx));
    end
    hi = v.qp[0].sq_block_addr(v.qp[0].sq_pi - 16'd1) + `OMR_BLK_BYTES;
    lr = env.node[0].mem.add_lat_range(lo, hi, refill_delay, 0);
    info($sformatf("SQ blocks 2..%0d of A QP %0d (0x%0h..0x%0h) read %0d cycles late", n_old + 1,
                   v.qp[0].qid, lo, hi, refill_delay));
    ring(v, 0);
    wait_conn_idle(v, 0, "connection 0: the two Writes before the write-back error");
    void'(check(lr.hits != 0, "the refill of the old SQ blocks was issued before the break"));
    r = env.node[0].mem.add_err_range(a, a + `OMR_CTX_BYTES, `OMR_AXI_RESP_SLVERR, 1'b0, 1'b1);
    r.max_hits = 1;
    model.ctx_wb_err(0, v.qp[0].qid);
    info($sformatf("context write-back error on A QP %0d (0x%0h)", v.qp[0].qid, a));
    fa.qp_cmd(`OMR_QPC_FLUSH, v.qp[0].qid);
    wait_events(0, 1, "connection 0: QP broken event");
    void'(check(
        r.hits == 1, $sformatf("context error range answered %0d bursts, 1 expected", r.hits)
    ));
    env.wait_core(1000);
    reset_conn(v, 0);
    set_timeout(v);
    void'(check(env.core.cycle < lr.last_ready, $sformatf(
                "re-creation done at cycle %0d, before the delayed refill can return (cycle %0d)",
                env.core.cycle,
                lr.last_ready
                )));
    batch(v, 3);
    batch(v, 3);
    wait_conn_idle(v, 0, "connection 0: traffic on the re-created QPs");
    while (env.core.cycle < lr.last_ready + 2000) env.wait_core(100);
    batch(v, 3);
    wait_conn_idle(v, 0, "connection 0: traffic after the delayed refill returned");
  endtask

  virtual task body();
    info($sformatf("QP re-created with a refill in flight beside %0d other connections", n_bg));
    setup_bg();
    connect(1, -1, 1'b0, 0, 1);
    connect_bg();
    foreach (conns[i]) set_timeout(conns[i]);
    env.wd.set_note("enabling");
    env.enable();
    fork
      background();
      victim(conns[0]);
    join
    if (stall_seen) dump_sched(0, conns[0].qp[0].qid);
    drain_traffic("re-creation with a refill in flight");
    check_states();
    finish_e2e();
  endtask
endclass
