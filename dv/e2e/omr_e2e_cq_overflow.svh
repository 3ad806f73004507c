// omr_e2e_cq_overflow: CQ overflow. Connection 0's SQ completions on A go to CQ 2, an 8-entry
// ring firmware never consumes (no CQ doorbell), and 12 signaled single-packet Writes are
// posted. The reference model predicts: the first 8 CQEs in the ring (phase 1), the ninth
// putting the CQ in error with a CQ error event (OMR_ERR_CQ_OVERFLOW, CQN 2), no further
// entry written, every Write's payload at B, and the QP still running (no QP error).
class omr_e2e_cq_overflow extends omr_e2e_base;
  virtual task body();
    omr_cq        cq;
    omr_wqe       w;
    omr_ref_msg   m;
    int unsigned  n = plusarg_int("writes", 12);
    int unsigned  waited = 0;
    byte unsigned b                             [$];
    info($sformatf("CQ overflow: %0d Writes into an 8-entry CQ", n));
    setup_eq();
    for (int i = 0; i < 2; i++) begin
      make_cq(i, 0, 12, 1'b1, cq);
      make_cq(i, 1, 12, 1'b1, cq);
    end
    make_cq(0, 2, 3, 1'b0, cq);
    make_cq(1, 2, 3, 1'b1, cq);
    connect(1, -1, 1'b0, 2, 1);
    for (int i = 0; i < 2; i++) make_regions(i, 1, 65536, 1, 1 << 18);
    env.enable();
    max_outstanding = n;
    for (int unsigned k = 0; k < n; k++) begin
      w       = write_wqe(conns[0], 0, 1'b0, rng.range(1, conns[0].qp[0].mtu()), 1, 1'b1);
      w.flags = 8'(1 << `OMR_WQF_SIGNALED);
      post(conns[0], 0, w, 1'b0, m);
      ring(conns[0], 0);
    end
    // Nothing is polled on CQ 2: wait for the overflow event (the first entry of A's event
    // ring), then a quiet period.
    env.wd.set_note("CQ overflow event on A");
    do begin
      env.node[0].mem.read_bytes(eq[0].base, `OMR_AEV_BYTES, b);
      if (b[`OMR_AEV_PHASE_BYTE][7]) break;
      env.wait_core(16);
      waited += 16;
    end while (waited < stall_cycles);
    if (waited >= stall_cycles) begin
      error($sformatf("no async event on A within %0d cycles of the last doorbell", stall_cycles));
      diagnose();
      dump_qp(0, conns[0].qp[0].qid);
      dump_qp(1, conns[0].qp[1].qid);
    end
    drain_traffic("CQ overflow");
    finish_e2e();
  endtask

  function new(string name, omr_env env);
    super.new(name, env);
  endfunction
endclass
