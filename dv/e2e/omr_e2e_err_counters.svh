// omr_e2e_err_counters: the observability counters on every error source's event. Counters
// 0 to 24 of both instances select (event number 16 * unit + bit, Register map, Unit blocks)
// the completion unit's error events 0 to 11 (Completion unit, Events: the error controller's
// report per source OMR_ESRC_*, the overflow reports, CQE and event entry write failures),
// completion unit events 7, 8, 9 and 11, key unit events 5 and 6, descriptor cache event 8,
// responder events 8 and 11, requester retransmission events 3 and 15 and DMA engine events
// 2 and 3 (their chapters' Events tables). A snapshot clears them; then, each on a connection
// of its own, at the same time:
//   local protection   a one-packet Write whose SGE's region lacks local read (A);
//   remote access      a one-packet Write whose rkey's region lacks remote write (B refuses);
//   remote invalid     a one-packet Send longer than its receive WQE (B: local length error);
//   retry exceeded     every frame to the responder dropped, RETRY_LIM 3 (A);
//   descriptor fetch   the first read of a WQE's SQ block answered with SLVERR (A);
//   gather             SLVERR in the middle of packet 2 of a 4-MTU Write (A);
//   CQE write          the third CQE write to an unpolled CQ answered with SLVERR (A);
//   context fill       the first read of a QP's context line answered with SLVERR (A).
// Once every one of them has completed, a snapshot: each count against the number injected
// (the expected table in expect_round1; exact where the chapters fix the number of reports,
// a range where they leave it open), and per instance the error controller's balance: every
// report it takes (error events 0 to 7) ends as a queue moved to ERROR (event 7), a queue
// reported broken (event 8) or a report dropped for a queue already in error (event 9).
// Then a second round of two errors (a descriptor fetch error and a local protection error on
// two more connections) and a snapshot: the counts of that round alone (the counters restarted
// from zero). Then a quiet period and a third snapshot: every count zero. +bg connections
// (default 16) carry Writes and Sends throughout on A's CQ 0 and B's CQ 1; the reference model
// predicts every CQE, event and byte of the faults and the background.
class omr_e2e_err_counters extends omr_e2e_err_base;
  localparam int unsigned NCTR = 25;

  int unsigned     ev_of           [NCTR];
  string           name_of         [NCTR];
  // Expected count range per node and counter, and the AXI error ranges per node (their hits
  // are what the DMA engine's error events must count).
  longint unsigned lo              [2][NCTR];
  longint unsigned hi              [2][NCTR];
  omr_axi_err_range rd_err         [2][$];
  omr_axi_err_range wr_err         [2][$];
  int unsigned     broken_conn     = 0;

  function new(string name, omr_env env);
    super.new(name, env);
  endfunction

  function void add_ctr(int unsigned i, int unsigned unit, int unsigned bit_n, string what);
    ev_of[i]   = 16 * unit + bit_n;
    name_of[i] = $sformatf("%s (event %0d)", what, 16 * unit + bit_n);
  endfunction

  function void define_counters();
    string src[8] = '{
        "context cache",
        "descriptor cache",
        "segmenter",
        "key unit",
        "TX frame builder",
        "responder",
        "requester retransmission",
        "overflowed CQ"
    };
    for (int b = 0; b < 8; b++)
      add_ctr(b, `OMR_EVU_CQ_ERR, b, {"error controller took a report: ", src[b]});
    add_ctr(8, `OMR_EVU_CQ_ERR, 8, "overflow report merged");
    add_ctr(9, `OMR_EVU_CQ_ERR, 9, "overflow report dropped");
    add_ctr(10, `OMR_EVU_CQ_ERR, 10, "CQE write failed");
    add_ctr(11, `OMR_EVU_CQ_ERR, 11, "event entry write failed");
    add_ctr(12, `OMR_EVU_CQ, 7, "queue moved to ERROR");
    add_ctr(13, `OMR_EVU_CQ, 8, "queue reported broken");
    add_ctr(14, `OMR_EVU_CQ, 9, "report for a queue already in error dropped");
    add_ctr(15, `OMR_EVU_CQ, 11, "CQE or event entry write failed");
    add_ctr(16, `OMR_EVU_KTU, 6, "key unit violation");
    add_ctr(17, `OMR_EVU_KTU, 5, "key unit walk AXI error");
    add_ctr(18, `OMR_EVU_DESC, 8, "descriptor refill AXI error reported");
    add_ctr(19, `OMR_EVU_RESP, 8, "responder error reported");
    add_ctr(20, `OMR_EVU_RESP, 11, "responder key refusal, invalid opcode or length error");
    add_ctr(21, `OMR_EVU_RETX, 3, "fatal NAK processed");
    add_ctr(22, `OMR_EVU_RETX, 15, "retry limit exceeded");
    add_ctr(23, `OMR_EVU_DMA, 2, "DMA read burst with an error");
    add_ctr(24, `OMR_EVU_DMA, 3, "DMA write burst with an error");
  endfunction

  task select_all();
    for (int s = 0; s < 2; s++) for (int i = 0; i < NCTR; i++) env.node[s].fw.ctr_select(i, ev_of[i]);
  endtask

  function void expect_zero();
    for (int s = 0; s < 2; s++)
    for (int i = 0; i < NCTR; i++) begin
      lo[s][i] = 0;
      hi[s][i] = 0;
    end
  endfunction

  function void expect_n(int s, int unsigned i, longint unsigned n);
    lo[s][i] = n;
    hi[s][i] = n;
  endfunction

  function longint unsigned hits(const ref omr_axi_err_range r[$]);
    longint unsigned n = 0;
    foreach (r[i]) n += 64'(r[i].hits);
    return n;
  endfunction

  // Snapshot on both nodes and the checks against lo/hi and the error controller's balance.
  task snapshot_check(string round);
    longint unsigned v   [NCTR];
    longint unsigned taken;
    for (int s = 0; s < 2; s++) env.node[s].fw.ctr_snapshot();
    for (int s = 0; s < 2; s++) begin
      taken = 0;
      for (int i = 0; i < NCTR; i++) env.node[s].fw.ctr_read(i, v[i]);
      for (int i = 0; i < NCTR; i++) begin
        void'(check(v[i] >= lo[s][i] && v[i] <= hi[s][i], (lo[s][i] == hi[s][i]) ? $sformatf(
                    "%s, %s: counter %0d, %s: %0d, expected %0d",
                    round,
                    env.node[s].label,
                    i,
                    name_of[i],
                    v[i],
                    lo[s][i]
                    ) : $sformatf(
                    "%s, %s: counter %0d, %s: %0d, expected %0d to %0d",
                    round,
                    env.node[s].label,
                    i,
                    name_of[i],
                    v[i],
                    lo[s][i],
                    hi[s][i]
                    )));
      end
      for (int i = 0; i < 8; i++) taken += v[i];
      void'(check(taken == v[12] + v[13] + v[14], $sformatf(
                  "%s, %s: error controller took %0d reports, moved %0d queues to ERROR, reported %0d broken, dropped %0d",
                  round,
                  env.node[s].label,
                  taken,
                  v[12],
                  v[13],
                  v[14]
                  )));
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Injections (each on a connection whose earlier WQEs have completed)
  // ---------------------------------------------------------------------------------------
  // A one-packet Write whose only SGE lies in a region of A without local read.
  task local_prot(omr_e2e_conn c, int unsigned tag);
    omr_mr               mr;
    omr_mr               dmr;
    omr_wqe              w;
    omr_ref_msg          m;
    byte unsigned        b                 [$];
    int unsigned         n = rng.range(1, c.qp[0].mtu());
    bit           [63:0] va = 64'h0000_6100_0000_0000 + (64'(tag) << 32) + 64'(rng.range(0, 4095));
    mr      = env.node[0].fw.register_region(va, 64'(n + 64), pd, 8'(1 << `OMR_KR_LOCAL_WRITE));
    fill_random(0, mr, mr.va, n + 64, b);
    w       = new_wqe(`OMR_WOP_WRITE);
    w.flags = 8'(1 << `OMR_WQF_SIGNALED);
    w.raddr = dst_area(1, n, 1'b1, dmr);
    w.rkey  = dmr.key();
    w.add_sge(mr.va + 64'(rng.range(0, 63)), n, mr.key());
    post(c, 0, w, 1'b0, m);
    ring(c, 0);
    info($sformatf("local protection error: %s", m.convert2string()));
  endtask

  // A one-packet Write to a region of B that lacks remote write (NAK access).
  task remote_access(omr_e2e_conn c);
    omr_mr               mr;
    omr_wqe              w;
    omr_ref_msg          m;
    byte unsigned        g                 [$];
    int unsigned         n = rng.range(1, c.qp[0].mtu());
    bit           [63:0] va = 64'h0000_6200_0000_0000 + 64'(rng.range(0, 4095));
    mr = env.node[1].fw.register_region(va, 64'(n + 256), pd,
                                        8'(1 << `OMR_KR_LOCAL_WRITE) | 8'(1 << `OMR_KR_REMOTE_READ));
    repeat (n + 2 * GUARD) g.push_back(GUARD_BYTE);
    foreach (g[i]) env.node[1].mem.write8(mr.pa - GUARD64 + 64'(i), g[i]);
    model.track_pa(1, mr.pa - GUARD64, n + 2 * GUARD, "target of the Write without remote write");
    w       = new_wqe(`OMR_WOP_WRITE);
    w.flags = 8'(1 << `OMR_WQF_SIGNALED);
    w.raddr = mr.va;
    w.rkey  = mr.key();
    add_src_sges(w, 0, n, 1, 1'b1);
    post(c, 0, w, 1'b0, m);
    ring(c, 0);
    info($sformatf("remote access error: %s", m.convert2string()));
  endtask

  // A one-packet Send 1 to 40 bytes longer than the receive WQE posted for it (NAK invalid).
  task remote_invalid(omr_e2e_conn c);
    omr_wqe      w;
    omr_ref_msg  m;
    int unsigned cap;
    post_recv_for(c, 1, rng.range(20, 100), 1, 1'b1);
    ring_rq(c, 1);
    cap = 32'(c.recvs[1][c.recvs[1].size()-1].cap);
    w = send_wqe(c, 0, 1'b0, cap + rng.range(1, 40), 1, 1'b1);
    w.flags = 8'(1 << `OMR_WQF_SIGNALED);
    post(c, 0, w, 1'b0, m);
    ring(c, 0);
    info($sformatf("remote invalid error (receive WQE of %0d bytes): %s", cap, m.convert2string()));
  endtask

  // Every frame from A to the connection's responder dropped; the QP's RETRY_LIM (3) runs out.
  task retry_exceeded(omr_e2e_conn c);
    omr_wqe     w;
    omr_ref_msg m;
    void'(env.link.add_drop(0, int'(c.qp[1].qid), omr_link_model::DROP_ANY, -1, 0, 0));
    model.hold_qp(0, c.qp[0]);
    w       = write_wqe(c, 0, 1'b0, rng.range(1, 2 * c.qp[0].mtu()), 1, 1'b1);
    w.flags = 8'(1 << `OMR_WQF_SIGNALED);
    post(c, 0, w, 1'b0, m);
    ring(c, 0);
    model.fail_held(0, c.qp[0], `OMR_ERR_RETRY);
    info($sformatf("retry exceeded: %s", m.convert2string()));
  endtask

  task desc_fetch(omr_e2e_conn c);
    omr_axi_err_range r;
    post_desc_err(c, 2, `OMR_AXI_RESP_SLVERR, r);
    rd_err[0].push_back(r);
    ring(c, 0);
  endtask

  task gather(omr_e2e_conn c);
    int unsigned n0 = env.node[0].mem.err_ranges.size();
    post_gather_err(c, 1'b0, `OMR_AXI_RESP_SLVERR, 3);
    for (int unsigned i = n0; i < env.node[0].mem.err_ranges.size(); i++)
      rd_err[0].push_back(env.node[0].mem.err_ranges[i]);
    ring(c, 0);
  endtask

  // Connection c's SQ completions go to A's unpolled CQ 2 (16 entries); the third CQE write
  // (slot 2, an even slot: see omr_e2e_err_cqe_wr) is answered with SLVERR.
  task cqe_write(omr_e2e_conn c);
    omr_axi_err_range r;
    omr_cq            cq = env.node[0].fw.cqs[2];
    longint unsigned  a = cq.base + 2 * `OMR_CQE_BYTES;
    r = env.node[0].mem.add_err_range(a, a + `OMR_CQE_BYTES, `OMR_AXI_RESP_SLVERR, 1'b0, 1'b1);
    wr_err[0].push_back(r);
    model.add_cqe_wr_err(0, 2, 2);
    for (int unsigned k = 0; k < 2; k++) begin
      more_writes(c, 1, 1'b1);
      wait_slots(0, 2, k + 1, $sformatf("CQE write victim: CQE %0d in CQ 2", k));
    end
    more_writes(c, 1, 1'b1);
    wait_hits(r, "CQE write victim: the failing CQE write");
  endtask

  task ctx_fill(omr_e2e_conn c);
    omr_axi_err_range r;
    longint unsigned  a = env.node[0].fw.ctx_base + 64'(c.qp[0].qid) * `OMR_CTX_BYTES;
    env.node[0].fw.qp_cmd(`OMR_QPC_FLUSH, c.qp[0].qid);
    env.wait_core(2000);
    env.node[0].fw.qp_cmd(`OMR_QPC_INVAL, c.qp[0].qid);
    r = env.node[0].mem.add_err_range(a, a + `OMR_CTX_BYTES, `OMR_AXI_RESP_SLVERR, 1'b1, 1'b0);
    r.max_hits = 1;
    rd_err[0].push_back(r);
    model.add_ctx_fill_err(0, c.qp[0].qid);
    more_writes(c, 1, 1'b1);
    wait_hits(r, "context fill victim: the failing context read");
  endtask

  task wait_hits(omr_axi_err_range r, string what);
    int unsigned waited = 0;
    env.wd.set_note(what);
    while (r.hits == 0 && waited < stall_cycles) begin
      env.wait_core(16);
      waited += 16;
    end
    void'(check(r.hits != 0, $sformatf("%s: answered within %0d cycles", what, stall_cycles)));
  endtask

  // Until every completion of connection c is in: A's SQ stream and, when rq, B's RQ stream.
  task wait_done(omr_e2e_conn c, bit rq, string what);
    int unsigned n = 0;
    wait_conn_idle(c, 0, what);
    if (!rq) return;
    env.wd.set_note(what);
    while (!stall_seen && sb.outstanding_stream(1, 32'(c.qp[1].rq_cqn), c.qp[1].qid, 1'b1) != 0)
    begin
      @(posedge env.core.clk);
      n++;
      if (sb.stalled(stall_cycles) || n > drain_cycles) stalled_now(what);
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Expected counts
  // ---------------------------------------------------------------------------------------
  function void expect_round1();
    expect_zero();
    // A: one report of the context cache, the descriptor cache and the key unit each; the TX
    // frame builder's for the gather error, and possibly one more for the local protection
    // error's packet, whose piece the key unit marks (the chapters do not say whether the
    // frame builder reports a frame the key unit marked; such a second report is dropped as
    // the queue is in error); requester retransmission's for the two fatal NAKs and the retry
    // limit.
    expect_n(0, `OMR_ESRC_CTX, 1);
    expect_n(0, `OMR_ESRC_DESC, 1);
    lo[0][`OMR_ESRC_SEG] = 0;
    // The context fill error's service ends with the segmenter's report (Completion unit,
    // Error sources, context fill); whether that report goes to the error controller or only
    // to the scheduler, which parks the queue, the chapter leaves open.
    hi[0][`OMR_ESRC_SEG] = 1;
    expect_n(0, `OMR_ESRC_KTU, 1);
    lo[0][`OMR_ESRC_TXB] = 1;
    hi[0][`OMR_ESRC_TXB] = 2;
    expect_n(0, `OMR_ESRC_RETX, 3);
    expect_n(0, 10, 1);
    expect_n(0, 12, 6);  // local protection, remote access, remote invalid, retry, desc, gather
    expect_n(0, 13, 1);  // context fill
    hi[0][14] = 64'hFFFF_FFFF;  // bounded by the balance check
    expect_n(0, 15, 1);
    expect_n(0, 16, 1);
    expect_n(0, 18, 1);
    expect_n(0, 21, 2);
    expect_n(0, 22, 1);
    expect_n(0, 23, hits(rd_err[0]));
    expect_n(0, 24, hits(wr_err[0]));
    // B: the responder's reports of the refused Write and the too long Send.
    expect_n(1, `OMR_ESRC_RESP, 2);
    expect_n(1, 12, 2);
    hi[1][14] = 64'hFFFF_FFFF;
    expect_n(1, 16, 1);  // the rkey without remote write
    expect_n(1, 19, 2);
    expect_n(1, 20, 2);
  endfunction

  function void expect_round2(longint unsigned rd_hits);
    expect_zero();
    expect_n(0, `OMR_ESRC_DESC, 1);
    expect_n(0, `OMR_ESRC_KTU, 1);
    hi[0][`OMR_ESRC_TXB] = 1;
    expect_n(0, 12, 2);
    hi[0][14] = 64'hFFFF_FFFF;
    expect_n(0, 16, 1);
    expect_n(0, 18, 1);
    expect_n(0, 23, rd_hits);
  endfunction

  virtual task body();
    omr_cq           cq;
    omr_e2e_conn     v                                                      [$];
    omr_e2e_conn     keep                                                   [$];
    longint unsigned rd_hits1;
    info($sformatf("error counters beside %0d other connections", n_bg));
    define_counters();
    setup_bg();
    make_cq(0, 2, 4, 1'b0, cq);
    make_cq(1, 2, 4, 1'b1, cq);
    // 0 local protection, 1 remote access, 2 remote invalid, 3 retry, 4 descriptor, 5 gather,
    // 6 CQE write (SQ CQ 2), 7 context fill, 8 and 9 the second round.
    connect(6, -1, 1'b0, 0, 1);
    connect(1, -1, 1'b0, 2, 1);
    connect(3, -1, 1'b0, 0, 1);
    for (int i = 0; i < 10; i++) v.push_back(conns[i]);
    broken_conn = 7;
    // The retry victim's requester with RETRY_LIM 3 and a 16-tick timeout, rewritten before
    // the queues are enabled.
    v[3].qp[0].retry_lim = 4'd3;
    v[3].qp[0].timeout   = 16'd16;
    env.node[0].fw.create_qp(v[3].qp[0]);
    connect_bg();
    env.wd.set_note("enabling");
    env.enable();
    select_all();
    for (int s = 0; s < 2; s++) env.node[s].fw.ctr_snapshot();
    fork
      background();
      begin
        // Good Writes first on the victims that need their QP idle with a warm context.
        for (int i = 0; i < 6; i++) if (i != 3) more_writes(v[i], 2, 1'b1);
        for (int i = 0; i < 6; i++) if (i != 3) wait_conn_idle(v[i], 0, "victims: good Writes");
        fork
          local_prot(v[0], 1);
          remote_access(v[1]);
          remote_invalid(v[2]);
          retry_exceeded(v[3]);
          desc_fetch(v[4]);
          gather(v[5]);
          cqe_write(v[6]);
          ctx_fill(v[7]);
        join
        wait_done(v[0], 1'b0, "local protection victim: CQEs");
        wait_done(v[1], 1'b1, "remote access victim: CQEs");
        wait_done(v[2], 1'b1, "remote invalid victim: CQEs");
        wait_done(v[3], 1'b0, "retry victim: CQEs");
        wait_done(v[4], 1'b0, "descriptor victim: CQEs");
        wait_done(v[5], 1'b0, "gather victim: CQEs");
        env.wd.set_note("round 1: settling");
        env.wait_core(4000);
        expect_round1();
        rd_hits1 = hits(rd_err[0]);
        snapshot_check("round 1");
        // Round 2: two more errors, counted from zero.
        more_writes(v[8], 2, 1'b1);
        more_writes(v[9], 2, 1'b1);
        wait_conn_idle(v[8], 0, "round 2: good Writes");
        wait_conn_idle(v[9], 0, "round 2: good Writes");
        desc_fetch(v[8]);
        local_prot(v[9], 2);
        wait_done(v[8], 1'b0, "round 2 descriptor victim: CQEs");
        wait_done(v[9], 1'b0, "round 2 local protection victim: CQEs");
        env.wd.set_note("round 2: settling");
        env.wait_core(4000);
        expect_round2(hits(rd_err[0]) - rd_hits1);
        snapshot_check("round 2");
      end
    join
    drain_traffic("error counters");
    // Round 3: nothing happened since round 2's snapshot but background traffic.
    expect_zero();
    snapshot_check("round 3 (quiet)");
    // The context-fill victim's QP is broken (no STATE the model can give): left out.
    keep = conns;
    conns.delete();
    foreach (keep[i]) if (i != int'(broken_conn)) conns.push_back(keep[i]);
    check_states();
    conns = keep;
    finish_e2e();
  endtask
endclass
