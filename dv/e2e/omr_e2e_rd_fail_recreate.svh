// omr_e2e_rd_fail_recreate (+test=rd_fail_recreate): a QP whose Read failed placement, created
// again by the documented sequence, runs on its new state only (Register map, QP commands:
// the INVAL keeps a queue created again from running on its older incarnation's state;
// Integration guide, Bring-up sequence step 3 and Re-creating a broken QP steps 1, 2 and 4;
// Requirements, Errors; DRAM structures: one CQE per WQE, in WQE order). QP 12 of A to QP 20
// of B (MTU +mtu_code, default 1024 bytes), every SQ CQE of A on its CQ 0. Steps:
//   1. A posts a signaled Read of +len (3,000) bytes from B whose first response's placement
//      write (the first 64 bytes of its local buffer) the memory model answers with SLVERR,
//      and a signaled one-packet Write behind it, rung together. A link gate holds the Read's
//      last response (B to A) until A's QP reads ERROR or FLUSHED, then releases it;
//   2. checks: the Read's CQE OMR_ERR_AXI_SCATTER, the Write's OMR_ERR_FLUSH, A's QP in ERROR
//      (or FLUSHED) with ERR_SYN OMR_ERR_AXI_SCATTER, the Read's last response reached A after
//      that state was read;
//   3. both QPs created again, each side by: QP_CMD ACCEPT 0; requester DRAIN, polled until
//      done; a wait until TMR_QUEUED reads clear; the creation sequence (a new context in DRAM
//      with new SQ and RQ rings and new first PSNs, QP_CMD INVAL, the scheduler queue entry,
//      QP_CMD ACCEPT 1);
//   4. three times: A posts a signaled Read of +len bytes into a new region (no memory error
//      anywhere) and a signaled one-packet Write, rings, and waits for their CQEs.
// Checks: every CQE of the new queue success, one per WQE in WQE order; each Read's buffer
// holds B's bytes and its guard bytes are unchanged, B holds each Write's bytes; no further
// CQE within +quiet (20,000) cycles; A's and B's QPs READY at the end; one QP error event on
// A (the first incarnation's, compared by the scoreboard with the event the test declares)
// and none on B. The first wrong CQE of the run is named in an error of its own. Then a Write
// on another connection, checked by the scoreboard against the model.
class omr_e2e_rd_fail_recreate extends omr_e2e_rd_fail_base;
  localparam bit [63:0] VA_SRC = 64'h0000_6900_0000_0000;
  localparam bit [63:0] VA_BUF = 64'h0000_6A00_0000_0000;
  localparam bit [63:0] VA_RD = 64'h0000_6B00_0000_0000;
  localparam bit [63:0] VA_DST = 64'h0000_6C00_0000_0000;
  localparam int unsigned QA = 12;
  localparam int unsigned QB = 20;
  localparam int unsigned SLOT = 512;
  localparam int unsigned ROUNDS = 3;

  int unsigned len;
  int unsigned mtu_code;
  int unsigned quiet;

  function new(string name, omr_env env);
    super.new(name, env);
    len      = plusarg_int("len", 3000);
    mtu_code = plusarg_int("mtu_code", int'(`OMR_MTU_1024));
    quiet    = plusarg_int("quiet", 20000);
  endfunction

  // A's frames in: whether the Read response of PSN psn has arrived (once seen, stays set).
  task watch_rsp(omr_channel#(omr_frame) ch, bit [23:0] psn, ref bit seen, ref longint unsigned at);
    omr_frame f;
    omr_pkt   p;
    while (ch.try_get(
        f
    )) begin
      p = omr_wire::parse(f.data);
      if (!p.is_transport || p.dqpn != 32'(QA)) continue;
      if ((p.opcode == `OMR_OPC_READ_RSP_LAST || p.opcode == `OMR_OPC_READ_RSP_ONLY) &&
          p.psn[23:0] == psn && !seen) begin
        seen = 1'b1;
        at   = env.core.cycle;
        info($sformatf("the Read's last response (PSN 0x%06h) reached A at cycle %0d", psn, at));
      end
    end
  endtask

  // Steps 1 and 2 of the re-creation on side s: RX of the QP off, requester records drained,
  // the timer wheel done with the queue.
  task quiesce(int s, int unsigned qid);
    omr_fw_agent                       fw = env.node[s].fw;
    bit          [               31:0] r;
    bit          [`OMR_CTX_LINE_W-1:0] l;
    int unsigned                       waited;
    fw.qp_cmd(`OMR_QPC_ACCEPT, qid, 32'h0);
    fw.wr(`OMR_RB_RETX | 24'h000, 32'(qid));
    waited = 0;
    do begin
      fw.rd(`OMR_RB_RETX | 24'h000, r);
      waited++;
    end while (r[31] && waited < 1000);
    void'(check(
        !r[31], $sformatf("%s: requester drain of QP %0d finished", env.node[s].label, qid)
    ));
    waited = 0;
    do begin
      fw.qp_read_line(qid, l);
      if (!l[`OMR_CX_TMR_QUEUED]) break;
      env.wait_core(1000);
      waited += 1000;
    end while (waited < 400000);
    void'(check(
        !l[`OMR_CX_TMR_QUEUED],
        $sformatf(
            "%s QP %0d: TMR_QUEUED clear before the re-creation (%0d cycles)",
            env.node[s].label,
            qid,
            waited)
    ));
  endtask

  virtual task body();
    omr_fw_agent fa = env.node[0].fw;
    omr_fw_agent fb = env.node[1].fw;
    omr_channel #(omr_frame) a_rx = env.node[0].mac.rx_pub.subscribe({name, ".a_rx"});
    int unsigned mtu = 256 << mtu_code;
    int unsigned npk = (len + mtu - 1) / mtu;
    bit [7:0] code = `OMR_ERR_AXI_SCATTER;
    omr_cq cqb;
    omr_qp qa;
    omr_qp qb;
    omr_mr smr;
    omr_mr bmr;
    omr_mr dmr;
    omr_mr vmr[$];
    omr_wqe wq[$];
    bit [15:0] idx[$];
    bit [7:0] st[$];
    int unsigned sts[$];
    omr_wqe w;
    bit [15:0] ix;
    byte unsigned bytes[$];
    bit [23:0] rd_last;
    int gate;
    bit seen;
    longint unsigned seen_at;
    longint unsigned err_at;
    bit [`OMR_CTX_LINE_W-1:0] l;
    bit [7:0] state;
    int unsigned waited;
    int unsigned n_old;
    bit ok;
    omr_ref_exp_event ev;

    info($sformatf("a QP created again after a Read placement failure (%0d bytes)", len));
    sb.pkts.ignore = 1'b1;
    setup_eq();
    fa.create_cq(0, 6, 0, cq_a);
    fb.create_cq(1, 6, 0, cqb);
    make_pair(QA, QB, 3'(mtu_code), 24'h00_0100, 24'h00_0800, 16, qa, qb);

    // A: the Writes' source, the Reads' buffers (guard bytes; the first one fails). B: the
    // Reads' source, the Writes' target.
    smr = fa.register_region(VA_SRC, 64'(4 * SLOT), pd, 8'(1 << `OMR_KR_LOCAL_READ));
    fill_random(0, smr, VA_SRC, 4 * SLOT, bytes);
    bmr = fb.register_region(
        VA_RD,
        64'(32'((ROUNDS + 1) * 8192)),
        pd,
        8'((1 << `OMR_KR_LOCAL_READ) | (1 << `OMR_KR_REMOTE_READ))
    );
    fill_random(1, bmr, VA_RD, (ROUNDS + 1) * 8192, bytes);
    dmr = fb.register_region(VA_DST, 64'(4 * SLOT), pd,
                             8'((1 << `OMR_KR_REMOTE_WRITE) | (1 << `OMR_KR_LOCAL_WRITE)));
    for (int unsigned r = 0; r <= ROUNDS; r++) begin
      bit [63:0] va = VA_BUF + (64'(r) << 24);
      omr_mr mr = fa.register_region(
          va, 64'(len + 8192), pd, 8'((1 << `OMR_KR_LOCAL_READ) | (1 << `OMR_KR_LOCAL_WRITE))
      );
      bytes.delete();
      repeat (len + 8192) bytes.push_back(GUARD_BYTE);
      mr.write_va(env.node[0].mem, va, bytes);
      bmr.read_va(env.node[1].mem, VA_RD + 64'(r * 8192) + 64'h40, len, bytes);
      allow_bytes(0, mr, va + 64'h80, bytes);
      vmr.push_back(mr);
      smr.read_va(env.node[0].mem, VA_SRC + 64'(r * SLOT), SMALL, bytes);
      allow_bytes(1, dmr, VA_DST + 64'(r * SLOT), bytes);
    end
    begin
      longint unsigned pa = vmr[0].va2pa(VA_BUF + 64'h80);
      void'(env.node[0].mem.add_err_range(pa, pa + 64, `OMR_AXI_RESP_SLVERR, 1'b0, 1'b1));
    end
    env.enable();
    fork
      collect();
    join_none

    // 1. The failing Read and the Write behind it; the Read's last response held.
    w = rd_wqe(bmr, VA_RD + 64'h40, vmr[0], VA_BUF + 64'h80, len, 64'h5244_0000_0000_0000);
    wq.push_back(w);
    st.push_back(code);
    sts.push_back(ST_ONE);
    w = small_wqe(1'b0, smr, VA_SRC, dmr, VA_DST, 64'h5752_0000_0000_0000);
    wq.push_back(w);
    st.push_back(`OMR_ERR_FLUSH);
    sts.push_back(ST_ONE);
    rd_last = qa.npsn0 + 24'(npk - 1);
    gate    = env.link.add_gate(1, QA, omr_link_model::DROP_DATA, int'(rd_last));
    foreach (wq[k]) begin
      fa.post_send(qa, wq[k], 1'b0, ix);
      idx.push_back(ix);
    end
    ev = new(0, `OMR_AEV_QP_ERROR, code, 32'(QA), "QP error of the first incarnation's Read");
    model.events.push_back(ev);
    fa.ring_sq(qa);

    env.wd.set_note("A's QP to ERROR with the Read's last response held");
    waited = 0;
    state  = `OMR_QPS_READY;
    while (waited < 50000) begin
      fa.qp_read_line(QA, l);
      state = l[`OMR_CX_STATE+:8];
      if (state == `OMR_QPS_ERROR || state == `OMR_QPS_FLUSHED) break;
      env.wait_core(200);
      waited += 200;
    end
    err_at = env.core.cycle;
    watch_rsp(a_rx, rd_last, seen, seen_at);
    void'(check(
        state == `OMR_QPS_ERROR || state == `OMR_QPS_FLUSHED,
        $sformatf(
            "A's QP %0d in ERROR or FLUSHED after its Read's failure (STATE %0d)", QA, state)
    ));
    void'(check(
        !seen && env.link.gate_held(
            gate
        ) >= 1,
        $sformatf(
            "the Read's last response held by the link until cycle %0d (held %0d)",
            err_at,
            env.link.gate_held(
                gate
            ))
    ));
    env.link.release_gate(gate);
    env.link.end_drop(gate);
    wait_cqes(QA, 2, cqe_wait, "the first incarnation's CQEs", ok);
    waited = 0;
    while (!seen && waited < 20000) begin
      watch_rsp(a_rx, rd_last, seen, seen_at);
      env.wait_core(10);
      waited += 10;
    end
    void'(check(seen && seen_at >= err_at, "the Read's last response reached A after ERROR"));
    env.wait_core(2000);
    void'(check_stream(QA, 0, wq, idx, st, sts, "first incarnation,"));
    check_state(0, QA, 1'b1, code);
    n_old = n_got(QA);

    // 3. Both QPs created again.
    env.wd.set_note("re-creating the QPs");
    quiesce(0, QA);
    quiesce(1, QB);
    begin
      omr_qp n[2];
      for (int s = 0; s < 2; s++) begin
        omr_qp o = (s == 0) ? qa : qb;
        n[s]               = new();
        n[s].qid           = o.qid;
        n[s].mtu_code      = o.mtu_code;
        n[s].pd            = o.pd;
        n[s].sq_cqn        = o.sq_cqn;
        n[s].rq_cqn        = o.rq_cqn;
        n[s].udp_sport     = o.udp_sport;
        n[s].rd_resp_depth = o.rd_resp_depth;
        n[s].rd_req_depth  = o.rd_req_depth;
        n[s].rq_max_sge    = o.rq_max_sge;
        n[s].npsn0         = 24'(o.npsn0 + 24'h10_0000);
      end
      for (int s = 0; s < 2; s++) begin
        n[s].rqpn  = 24'(n[1-s].qid);
        n[s].rmac  = env.node[1-s].fw.mac;
        n[s].rip   = env.node[1-s].fw.ip;
        n[s].epsn0 = n[1-s].npsn0;
      end
      fa.create_qp(n[0]);
      fb.create_qp(n[1]);
      qa = n[0];
      qb = n[1];
    end

    // 4. Three rounds of a Read into a new region and a Write on the new queue.
    wq.delete();
    idx.delete();
    st.delete();
    sts.delete();
    for (int unsigned r = 1; r <= ROUNDS; r++) begin
      w = rd_wqe(
          bmr,
          VA_RD + 64'(r * 8192) + 64'h40,
          vmr[r],
          VA_BUF + (64'(r) << 24) + 64'h80,
          len,
          64'h5244_0000_0000_0000 + 64'(r)
      );
      wq.push_back(w);
      w = small_wqe(
          1'b0,
          smr,
          VA_SRC + 64'(r * SLOT),
          dmr,
          VA_DST + 64'(r * SLOT),
          64'h5752_0000_0000_0000 + 64'(r)
      );
      wq.push_back(w);
      for (int k = 0; k < 2; k++) begin
        fa.post_send(qa, wq[wq.size()-2+k], 1'b0, ix);
        idx.push_back(ix);
        st.push_back(`OMR_ERR_NONE);
        sts.push_back(ST_ONE);
      end
      fa.ring_sq(qa);
      wait_cqes(QA, n_old + 2 * r, cqe_wait, $sformatf("round %0d of the new queue", r), ok);
    end
    env.wd.set_note("quiet period");
    waited = 0;
    while (waited < quiet) begin
      int unsigned n0 = got.size();
      env.wait_core(100);
      waited = (got.size() != n0) ? 0 : waited + 100;
    end
    collecting = 1'b0;
    env.wait_core(20);

    void'(check(
        check_stream(
            QA, n_old, wq, idx, st, sts, "new incarnation,"
        ),
        "the new queue's CQEs: one per WQE, in WQE order, every one success"
    ));
    first_wrong();
    check_state(0, QA, 1'b0, 8'h00);
    check_state(1, QB, 1'b0, 8'h00);
    for (int unsigned r = 1; r <= ROUNDS; r++) begin
      bit           [63:0] va = VA_BUF + (64'(r) << 24);
      byte unsigned        exp                          [$];
      bmr.read_va(env.node[1].mem, VA_RD + 64'(r * 8192) + 64'h40, len, exp);
      void'(compare_va(0, vmr[r], va + 64'h80, exp, $sformatf("the new queue's Read %0d", r)));
      void'(check_guard(0, vmr[r], va, 128, GUARD_BYTE, $sformatf("guard before Read %0d", r)));
      void'(check_guard(
          0, vmr[r], va + 64'h80 + 64'(len), 128, GUARD_BYTE, $sformatf("guard after Read %0d", r)
      ));
      smr.read_va(env.node[0].mem, VA_SRC + 64'(r * SLOT), SMALL, exp);
      void'(compare_va(
          1,
          dmr,
          VA_DST + 64'(r * SLOT),
          exp,
          $sformatf(
              "B's bytes of the new queue's Write %0d", r)
      ));
    end
    other_qp();
    finish_e2e();
  endtask
endclass
