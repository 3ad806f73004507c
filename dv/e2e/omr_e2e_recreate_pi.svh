// omr_e2e_recreate_pi: a QP created again with the same QPN by the documented creation
// sequence starts with nothing to do (Descriptor cache, Invalidation: a queue created again
// starts its rings at index 0; Integration guide, Bring-up sequence step 3 and Re-creating a
// broken QP step 4: the new queue never runs on WQE blocks of the older one; Register map, QP
// commands: the INVAL keeps a queue created again from running on its older incarnation's
// state). Connection 0 (+bg background connections, default 4, on A's CQ 0 and B's CQ 1
// throughout; the victim's SQ CQ on A is CQ 2, its RQ CQ CQ 3):
//   1. three signaled two-block Writes (three SGEs each) on A's SQ ring A, one doorbell
//      (producer index 6); all complete;
//   2. both QPs created again, each side by: QP_CMD ACCEPT 0; requester DRAIN, polled until
//      done; a wait until TMR_QUEUED reads clear; a new context in DRAM (new SQ and RQ rings,
//      SQ_CI 0, new first PSNs); QP_CMD INVAL; the scheduler queue entry (enable, class, burst);
//      QP_CMD ACCEPT 1 (the firmware agent's and the reference driver's creation steps; no
//      doorbell). Before the entry write, A's new ring B holds at indices 0 to 5 three
//      two-block Write WQEs that firmware never posted (plausible fields: valid keys of
//      A's source region, a destination area at B tracked as bytes that must not change);
//   3. nothing is posted for +quiet cycles (default 4,000) from the start of the
//      re-creation: A must send no frame to the victim's B QP and A's CQ 2 must get no entry;
//   4. three signaled two-block Writes and Sends posted on ring B from index 0 and rung: they
//      run and complete (the scoreboard: CQEs, data, frames), the unposted blocks' destination
//      areas stay unchanged, every QP READY at the end.
// The scheduler entry of A's QP (QT_RESULT) is printed after each step (not checked: the
// Doorbell scheduler chapter does not say what its producer index reads after re-creation).
class omr_e2e_recreate_pi extends omr_e2e_err_base;
  int unsigned quiet;

  function new(string name, omr_env env);
    super.new(name, env);
    n_bg  = plusarg_int("bg", 4);
    quiet = plusarg_int("quiet", 4000);
  endfunction

  // Three signaled two-block (three-SGE) Writes and Sends on connection v, posted (with the
  // model) and rung once.
  protected task post_three(omr_e2e_conn v, bit with_send);
    omr_wqe      w;
    omr_ref_msg  m;
    int unsigned len;
    for (int k = 0; k < 3; k++) begin
      len = rng.range(3, 2 * v.qp[0].mtu());
      if (with_send && k == 1) begin
        post_recv_for(v, 1, len, 2, 1'b1);
        ring_rq(v, 1);
        w = send_wqe(v, 0, 1'b0, len, 3, 1'b1);
      end else begin
        w = write_wqe(v, 0, 1'b0, len, 3, 1'b1);
      end
      w.flags = 8'(1 << `OMR_WQF_SIGNALED);
      void'(check(w.nblocks() == 2, $sformatf("WQE of %0d blocks, 2 intended", w.nblocks())));
      post(v, 0, w, 1'b0, m);
    end
    ring(v, 0);
  endtask

  // The first-pass entries written so far in CQ cq of node `node` (phase bit set).
  protected function int unsigned cq_written(int node, omr_cq cq);
    byte unsigned b     [$];
    int unsigned  n = 0;
    for (int unsigned s = 0; s < cq.entries(); s++) begin
      env.node[node].mem.read_bytes(cq.entry_addr(s), `OMR_CQE_BYTES, b);
      if (b[`OMR_CQE_PHASE_BYTE][7]) n++;
    end
    return n;
  endfunction

  // A QP like q under the same number, with new rings and first PSNs.
  protected function omr_qp renew(omr_qp q);
    omr_qp n = new();
    n.qid       = q.qid;
    n.mtu_code  = q.mtu_code;
    n.pd        = q.pd;
    n.sq_cqn    = q.sq_cqn;
    n.rq_cqn    = q.rq_cqn;
    n.udp_sport = q.udp_sport;
    n.tos       = q.tos;
    n.vlan_en   = q.vlan_en;
    n.ack_every = q.ack_every;
    n.vlan_vid  = q.vlan_vid;
    n.vlan_pcp  = q.vlan_pcp;
    n.sq_log    = q.sq_log;
    n.rq_log    = q.rq_log;
    n.npsn0     = 24'(q.npsn0 + 24'h10_0000);
    return n;
  endfunction

  // The creation sequence of the firmware agent (create_qp), with blocks written into the new
  // SQ ring between its allocation and the scheduler entry write: rings zeroed, stale blocks
  // (index, bytes) written, context in DRAM, INVAL, scheduler entry, ACCEPT 1.
  protected task create_with_stale(int s, omr_qp q, const ref byte unsigned stale[$]);
    omr_fw_agent  fw = env.node[s].fw;
    byte unsigned b                   [$];
    byte unsigned blk                 [$];
    q.rq_log  = 5'((int'(q.rq_log) + int'(q.rq_stride_code()) > 16) ? 16 :
                               int'(q.rq_log) + int'(q.rq_stride_code()));
    q.sq_base = fw.dram.alloc(64'(1 << q.sq_log) * `OMR_BLK_BYTES, 4096);
    q.rq_base = fw.dram.alloc(64'(1 << q.rq_log) * `OMR_BLK_BYTES, 4096);
    env.node[s].mem.fill(q.sq_base, (1 << q.sq_log) * `OMR_BLK_BYTES, 8'h00);
    env.node[s].mem.fill(q.rq_base, (1 << q.rq_log) * `OMR_BLK_BYTES, 8'h00);
    for (int unsigned k = 0; k < stale.size() / `OMR_BLK_BYTES; k++) begin
      blk = stale[k*`OMR_BLK_BYTES : k*`OMR_BLK_BYTES+`OMR_BLK_BYTES-1];
      env.node[s].mem.write_bytes(q.sq_block_addr(16'(k)), blk);
    end
    q.context_bytes(b);
    env.node[s].mem.write_bytes(fw.ctx_base + 64'(q.qid) * `OMR_CTX_BYTES, b);
    fw.qp_cmd(`OMR_QPC_INVAL, q.qid);
    fw.sched_queue_setup(q.qid, 0);
    fw.qp_cmd(`OMR_QPC_ACCEPT, q.qid, 32'h1);
    fw.qps[q.qid] = q;
  endtask

  // Steps 2 and 3: both QPs of v created again, A's new ring holding unposted WQE blocks;
  // then the quiet window.
  protected task recreate(omr_e2e_conn v);
    omr_qp                                 n                                            [2];
    omr_wqe                                w;
    byte unsigned                          stale                                        [$];
    byte unsigned                          none                                         [$];
    byte unsigned                          b                                            [$];
    omr_frame                              fr                                           [$];
    omr_pkt                                p;
    bit              [               31:0] st;
    bit              [`OMR_CTX_LINE_W-1:0] l;
    int unsigned                           waited;
    int unsigned                           n_cqe0;
    int unsigned                           n_bad = 0;
    longint unsigned                       t0;
    omr_cq                                 cq = env.node[0].fw.cqs[32'(v.qp[0].sq_cqn)];
    for (int s = 0; s < 2; s++) n[s] = renew(v.qp[s]);
    for (int s = 0; s < 2; s++) begin
      n[s].rqpn  = 24'(n[1-s].qid);
      n[s].rmac  = env.node[1-s].fw.mac;
      n[s].rip   = env.node[1-s].fw.ip;
      n[s].epsn0 = n[1-s].npsn0;
    end
    // Unposted blocks: three two-block Writes with valid fields, unknown to the model.
    for (int k = 0; k < 3; k++) begin
      w       = write_wqe(v, 0, 1'b0, rng.range(3, 2 * v.qp[0].mtu()), 3, 1'b1);
      w.flags = 8'(1 << `OMR_WQF_SIGNALED);
      w.wrid  = {16'hDEAD, 48'(k)};
      w.to_bytes(b);
      foreach (b[i]) stale.push_back(b[i]);
    end
    void'(check(
        stale.size() == 6 * `OMR_BLK_BYTES,
        $sformatf(
            "unposted WQEs fill ring B's blocks 0 to 5 (%0d bytes)", stale.size())
    ));
    drain(tx[0], fr);
    fr.delete();
    n_cqe0 = cq_written(0, cq);
    t0     = env.core.cycle;
    env.wd.set_note($sformatf("re-creating %s", v.name()));
    for (int s = 0; s < 2; s++) begin
      omr_fw_agent fw = env.node[s].fw;
      fw.qp_cmd(`OMR_QPC_ACCEPT, n[s].qid, 32'h0);
      fw.wr(`OMR_RB_RETX | 24'h000, 32'(n[s].qid));
      waited = 0;
      do begin
        fw.rd(`OMR_RB_RETX | 24'h000, st);
        waited++;
      end while (st[31] && waited < 1000);
      void'(check(
          !st[31], $sformatf("%s: requester drain of QP %0d finished", env.node[s].label, n[s].qid)
      ));
      waited = 0;
      do begin
        fw.qp_read_line(n[s].qid, l);
        if (!l[`OMR_CX_TMR_QUEUED]) break;
        env.wait_core(1000);
        waited += 1000;
      end while (waited < 400000);
      void'(check(
          !l[`OMR_CX_TMR_QUEUED],
          $sformatf(
              "%s QP %0d: TMR_QUEUED clear before the re-creation (%0d cycles)",
              env.node[s].label,
              n[s].qid,
              waited)
      ));
    end
    // The old connection's last frames (ACKs) are in by now; count from here.
    drain(tx[0], fr);
    fr.delete();
    t0 = env.core.cycle;
    create_with_stale(0, n[0], stale);
    create_with_stale(1, n[1], none);
    model.add_conn(0, n[0], n[1]);
    for (int s = 0; s < 2; s++) begin
      v.qp[s] = n[s];
      v.sent[s].delete();
      v.recvs[s].delete();
      v.pend_db[s].delete();
    end
    dump_sched(0, n[0].qid);
    env.wd.set_note("quiet window after the re-creation");
    while (env.core.cycle < t0 + 64'(quiet)) env.wait_core(50);
    drain(tx[0], fr);
    foreach (fr[i]) begin
      p = omr_wire::parse(fr[i].data);
      if (p.is_transport && p.dqpn[23:0] == 24'(n[1].qid)) begin
        if (n_bad == 0)
          error($sformatf(
                "A sent a frame to B QP %0d (opcode 0x%02h PSN 0x%06h) at cycle %0d, %0d cycles %s",
                n[1].qid,
                p.opcode,
                p.psn,
                fr[i].first_cycle,
                fr[i].first_cycle - t0,
                "after the re-creation began, with nothing posted"
                ));
        n_bad++;
      end
    end
    void'(check(
        n_bad == 0,
        $sformatf(
            "no frame from A to B QP %0d within %0d cycles of the re-creation (%0d sent)",
            n[1].qid,
            quiet,
            n_bad)
    ));
    void'(check(
        cq_written(
            0, cq
        ) == n_cqe0,
        $sformatf(
            "no CQE on A's CQ %0d within %0d cycles of the re-creation (%0d written)",
            cq.cqn,
            quiet,
            cq_written(
                0, cq
            ) - n_cqe0)
    ));
    dump_sched(0, n[0].qid);
  endtask

  virtual task body();
    omr_cq cq;
    info($sformatf("QP created again after producer index 6, beside %0d other connections", n_bg));
    setup_bg();
    for (int i = 0; i < 2; i++) begin
      make_cq(i, 2, 8, 1'b1, cq);
      make_cq(i, 3, 8, 1'b1, cq);
    end
    connect(1, -1, 1'b0, 2, 3);
    connect_bg();
    env.wd.set_note("enabling");
    env.enable();
    fork
      background();
      begin
        post_three(conns[0], 1'b0);
        void'(check(
            conns[0].qp[0].sq_pi == 16'd6,
            $sformatf(
                "ring A's producer index %0d after three two-block WQEs, 6 intended",
                conns[0].qp[0].sq_pi)
        ));
        wait_conn_idle(conns[0], 0, "connection 0: three Writes on ring A");
        dump_sched(0, conns[0].qp[0].qid);
        recreate(conns[0]);
        post_three(conns[0], 1'b1);
        wait_conn_idle(conns[0], 0, "connection 0: three WQEs on ring B");
      end
    join
    drain_traffic("QP created again");
    check_states();
    finish_e2e();
  endtask
endclass
