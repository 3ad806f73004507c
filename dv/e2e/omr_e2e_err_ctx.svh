// omr_e2e_err_ctx: context cache errors (+mode=fill or wb), then the broken QP reset and
// re-created by firmware and used again. On connection 0 (+bg background connections, default
// 16, on A's CQ 0 and B's CQ 1 throughout):
//   fill: the QP's line is written back and dropped (QP_CMD FLUSH, then INVAL after the
//         write-back has completed) and the first read of its context line in DRAM is
//         answered with SLVERR; one Write is posted and rung, whose service's context fill
//         fails;
//   wb:   two good Writes (completed) leave the line dirty; the first write to its context
//         line in DRAM is answered with SLVERR, and QP_CMD FLUSH forces the write-back.
// After the QP broken event, firmware resets both QPs of the connection and creates them again
// (omr_e2e_err_base::reset_conn), and six Writes and Sends run on them. The reference model
// predicts: a QP broken event (OMR_ERR_CTX_FILL or OMR_ERR_CTX_WB, the QPN) and nothing else for
// the fault (fill: the Write never sent and never completed: no flush is possible with the
// context unknown); then every message on the re-created QPs as on a new connection; every
// background CQE and byte as without the fault; every QP READY at the end.
// +tick=N [400] sets TICK, the core_clk cycles per timer tick, on both instances. The
// re-creation after a write-back error waits TIMER_SLOTS + 16 ticks (Integration guide, Context
// errors), 416,000 cycles at enclosure-100g with the default TICK; a shorter tick shortens that
// wait, and every requester's TIMEOUT is then raised to keep the retransmit timeout of 64 ticks
// of 400 cycles (25,600 core_clk cycles, so a loss-free run still has no timeout).
class omr_e2e_err_ctx extends omr_e2e_err_base;
  localparam int unsigned TIMEOUT_CYCLES = 64 * 400;
  string       mode;
  int unsigned tick;

  function new(string name, omr_env env);
    super.new(name, env);
    mode = plusarg_str("mode", "fill");
    if (mode != "fill" && mode != "wb") error({"+mode: unknown ", mode});
    tick = plusarg_int("tick", 400);
    if (tick == 0) error("+tick: 0 stops the timer tick");
  endfunction

  virtual function void configure();
    super.configure();
    for (int i = 0; i < 2; i++) env.node[i].fw.tick = 32'(tick);
  endfunction

  // With +tick below 400: both QPs' TIMEOUT raised to TIMEOUT_CYCLES and the QPs created again
  // with it, before any WQE is posted on them (at the start, and after the re-creation, which
  // makes QPs of the default TIMEOUT).
  protected task keep_timeout(omr_e2e_conn c);
    if (tick >= 400) return;
    for (int s = 0; s < 2; s++) begin
      c.qp[s].timeout = 16'((TIMEOUT_CYCLES + tick - 1) / tick);
      env.node[s].fw.create_qp(c.qp[s]);
    end
  endtask

  protected task traffic_after(omr_e2e_conn v);
    omr_wqe      w;
    omr_ref_msg  m;
    int unsigned len;
    for (int b = 0; b < 2; b++) begin
      for (int k = 0; k < 3; k++) begin
        len = rng.range(1, 3 * v.qp[0].mtu());
        if (k == 1) begin
          post_recv_for(v, 1, len, 2, 1'b1);
          ring_rq(v, 1);
          w = send_wqe(v, 0, b == 1, len, 2, 1'b1);
        end else begin
          w = write_wqe(v, 0, 1'b0, len, 2, 1'b1);
        end
        w.flags = 8'(1 << `OMR_WQF_SIGNALED);
        post(v, 0, w, 1'b0, m);
      end
      ring(v, 0);
    end
    wait_conn_idle(v, 0, "connection 0: traffic on the re-created QPs");
  endtask

  protected task victim(omr_e2e_conn v);
    omr_axi_err_range r;
    longint unsigned  a = env.node[0].fw.ctx_base + 64'(v.qp[0].qid) * `OMR_CTX_BYTES;
    if (mode == "wb") good_writes(v, 2, "connection 0: good Writes before the write-back error");
    if (mode == "fill") begin
      env.node[0].fw.qp_cmd(`OMR_QPC_FLUSH, v.qp[0].qid);
      env.wait_core(2000);
      env.node[0].fw.qp_cmd(`OMR_QPC_INVAL, v.qp[0].qid);
      r = env.node[0].mem.add_err_range(a, a + `OMR_CTX_BYTES, `OMR_AXI_RESP_SLVERR, 1'b1, 1'b0);
      r.max_hits = 1;
      model.add_ctx_fill_err(0, v.qp[0].qid);
      info($sformatf("context fill error on A QP %0d (0x%0h)", v.qp[0].qid, a));
      more_writes(v, 1, 1'b1);
    end else begin
      r = env.node[0].mem.add_err_range(a, a + `OMR_CTX_BYTES, `OMR_AXI_RESP_SLVERR, 1'b0, 1'b1);
      r.max_hits = 1;
      model.ctx_wb_err(0, v.qp[0].qid);
      info($sformatf("context write-back error on A QP %0d (0x%0h)", v.qp[0].qid, a));
      env.node[0].fw.qp_cmd(`OMR_QPC_FLUSH, v.qp[0].qid);
    end
    wait_events(0, 1, "connection 0: QP broken event");
    void'(check(
        r.hits == 1, $sformatf("context error range answered %0d bursts, 1 expected", r.hits)
    ));
    env.wait_core(1000);
    reset_conn(v, (mode == "wb") ? 0 : -1);
    keep_timeout(v);
    traffic_after(v);
  endtask

  virtual task body();
    info($sformatf("context %s error beside %0d other connections", mode, n_bg));
    setup_bg();
    connect(1, -1, 1'b0, 0, 1);
    connect_bg();
    foreach (conns[i]) keep_timeout(conns[i]);
    env.wd.set_note("enabling");
    env.enable();
    fork
      background();
      victim(conns[0]);
    join
    drain_traffic({"context ", mode, " error"});
    check_states();
    finish_e2e();
  endtask
endclass
