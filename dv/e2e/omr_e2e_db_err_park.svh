// omr_e2e_db_err_park: a doorbell that lands while its queue's service ends with a context fill
// error serves the queue (Doorbell scheduler, Table operations: a doorbell that lands while its
// queue is in service only updates the producer index and is never lost; an error report parks
// the queue and its next doorbell serves it again; Completion unit, Error sources, context
// fill: the scheduler parks the queue, its next doorbell serves it again, reading the context
// again; Register map: no doorbell is lost). A's QP of connection 0 is the only queue of A
// with traffic (so every dispatch stamp of A is its own); A's TICK is 0, so its timer wheel
// never reads the context. Per round r (delay d = +d_min + r x +d_step up to +d_max cycles):
//   1. QP_CMD FLUSH of the QP's line, a wait, QP_CMD INVAL: the next read of the context fills
//      from DRAM; that read (the first burst touching the line) answers SLVERR;
//   2. one signaled Write X posted and rung (doorbell 1): its service's context fill fails
//      (the QP broken event with OMR_ERR_CTX_FILL, expected by the test; no CQE, nothing sent
//      for that service); d cycles after doorbell 1 was taken, a second Write Y posted and
//      rung (doorbell 2);
//   3. doorbell 2 taken by the scheduler (its unit-boundary stamp) after the dispatch of
//      doorbell 1's service: the queue must be served again without another doorbell (the
//      fill now reads the intact context), so X and Y complete within +wait cycles (default
//      3,000); taken before that dispatch (coalesced into it): nothing is owed, and a third
//      doorbell serves the queue;
//   4. the error range answered exactly one burst.
// The scoreboard checks X and Y as normal messages (CQEs, data, frames) and the broken events.
// Printed: per round, the doorbell and dispatch cycles and whether the queue was served.
class omr_e2e_db_err_park extends omr_e2e_err_base;
  int unsigned d_min;
  int unsigned d_max;
  int unsigned d_step;
  int unsigned wait_served;
  int unsigned n_in_service;
  int unsigned n_lost;

  function new(string name, omr_env env);
    super.new(name, env);
    n_bg        = 0;
    d_min       = plusarg_int("d_min", 0);
    d_max       = plusarg_int("d_max", 60);
    d_step      = plusarg_int("d_step", 2);
    wait_served = plusarg_int("wait", 3000);
    if (d_step == 0) d_step = 1;
  endfunction

  virtual function void configure();
    super.configure();
    env.node[0].fw.tick = 32'd0;
  endfunction

  protected task post_write(omr_e2e_conn v);
    omr_wqe     w;
    omr_ref_msg m;
    w       = write_wqe(v, 0, 1'b0, rng.range(1, v.qp[0].mtu()), 1, 1'b1);
    w.flags = 8'(1 << `OMR_WQF_SIGNALED);
    post(v, 0, w, 1'b0, m);
    ring(v, 0);
  endtask

  // Waits up to n cycles for every SQ completion of v on A; returns 1 when they all came.
  protected task wait_done(omr_e2e_conn v, int unsigned n, output bit done);
    int unsigned waited = 0;
    done = 1'b0;
    while (waited < n) begin
      if (sb.outstanding_stream(0, 32'(v.qp[0].sq_cqn), v.qp[0].qid, 1'b0) == 0) begin
        done = 1'b1;
        return;
      end
      env.wait_core(10);
      waited += 10;
    end
  endtask

  protected task round(omr_e2e_conn v, int unsigned r, int unsigned d);
    omr_fw_agent      fa = env.node[0].fw;
    omr_axi_err_range er;
    omr_ref_exp_event ev;
    longint unsigned  a = fa.ctx_base + 64'(v.qp[0].qid) * `OMR_CTX_BYTES;
    longint unsigned  t_db1;
    longint unsigned  t_db2;
    longint unsigned  t_sq1;
    longint unsigned  t_sq2;
    longint unsigned  t_dsp;
    longint unsigned  t_rsp;
    bit               done;
    bit               owed;
    env.wd.set_note($sformatf("round %0d: context line flush", r));
    fa.qp_cmd(`OMR_QPC_FLUSH, v.qp[0].qid);
    env.wait_core(300);
    fa.qp_cmd(`OMR_QPC_INVAL, v.qp[0].qid);
    er = env.node[0].mem.add_err_range(a, a + `OMR_CTX_BYTES, `OMR_AXI_RESP_SLVERR, 1'b1, 1'b0);
    er.max_hits = 1;
    ev = new(
        0,
        `OMR_AEV_QP_BROKEN,
        `OMR_ERR_CTX_FILL,
        32'(v.qp[0].qid),
        $sformatf(
            "round %0d: context fill error of A QP %0d", r, v.qp[0].qid
        )
    );
    model.events.push_back(ev);
    env.wd.set_note($sformatf("round %0d: doorbells %0d cycles apart", r, d));
    post_write(v);
    t_db1 = fa.last_db_cycle;
    while (env.core.cycle < t_db1 + 64'(d)) @(posedge env.core.clk);
    post_write(v);
    t_db2 = fa.last_db_cycle;
    wait_done(v, wait_served, done);
    t_sq1 = omr_unit_stamps::first_at(0, omr_unit_stamps::SQDB, t_db1);
    t_sq2 = omr_unit_stamps::first_at(0, omr_unit_stamps::SQDB, t_db2);
    t_dsp = omr_unit_stamps::first_at(0, omr_unit_stamps::DSP, t_sq1);
    t_rsp = (t_dsp == 0) ? 0 : omr_unit_stamps::first_at(0, omr_unit_stamps::CTX_SEG_RSP, t_dsp);
    owed  = t_sq1 != 0 && t_sq2 != 0 && t_dsp != 0 && t_sq2 > t_dsp;
    info($sformatf(
         {
           "round %0d (delay %0d): doorbells taken at %0d and %0d, dispatch at %0d, ",
           "context response at %0d: doorbell 2 %s; served %0d"
         },
         r,
         d,
         t_sq1,
         t_sq2,
         t_dsp,
         t_rsp,
         owed ? "during or after the service" : "before the dispatch",
         done
         ));
    if (owed) begin
      n_in_service++;
      if (!done) begin
        n_lost++;
        if (n_lost == 1) dump_sched(0, v.qp[0].qid);
      end
      void'(check(
          done,
          $sformatf(
              {
                "round %0d: doorbell 2 taken at cycle %0d, %0d cycles after the dispatch ",
                "(context response at %0d), did not serve A QP %0d within %0d cycles"
              },
              r,
              t_sq2,
              t_sq2 - t_dsp,
              t_rsp,
              v.qp[0].qid,
              wait_served)
      ));
    end
    if (!done) begin
      fa.ring_sq(v.qp[0]);
      sb.note_progress();
      wait_conn_idle(v, 0, $sformatf("round %0d: after a third doorbell", r));
    end
    wait_events(0, r + 1, $sformatf("round %0d: QP broken event", r));
    void'(check(
        er.hits == 1,
        $sformatf(
            "round %0d: context error range answered %0d bursts, 1 expected", r, er.hits)
    ));
    env.wait_core(200);
  endtask

  virtual task body();
    int unsigned r = 0;
    info($sformatf(
         "doorbells %0d to %0d cycles after a doorbell whose service's fill fails", d_min, d_max));
    setup_bg();
    connect(1, -1, 1'b0, 0, 1);
    env.wd.set_note("enabling");
    env.enable();
    for (int unsigned d = d_min; d <= d_max; d += d_step) begin
      round(conns[0], r, d);
      r++;
    end
    void'(check(
        n_in_service != 0,
        $sformatf(
            "%0d of %0d rounds had doorbell 2 taken after the dispatch", n_in_service, r)
    ));
    info($sformatf(
         "%0d of %0d rounds owed a service to doorbell 2; %0d lost it", n_in_service, r, n_lost));
    drain_traffic("doorbells during failing services");
    check_states();
    finish_e2e();
  endtask
endclass
