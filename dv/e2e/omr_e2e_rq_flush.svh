// omr_e2e_rq_flush: the responder's RQ flush with several receive WQEs posted, Sends and
// Writes with immediate mixed. On connection 0, B posts +recvs receive WQEs (default 8) and
// rings its RQ doorbell once: the first +good (default 3) sized for the messages A sends first
// (Send, Write with immediate, Send with immediate in turn: each consumes one), the next one of
// 20 to 100 bytes, the rest of any size. A sends the good messages and the test waits for
// their completions on both sides; then A posts a Send longer than B's next receive WQE and
// +behind (default 3) Writes with immediate and Sends behind it, rung together. +bg
// connections (default 16) carry Writes and Sends throughout, their completions on A's CQ 0
// and B's CQ 1 with the victim's. Expected, from the Responder chapter (Receive WQEs, RQ
// flush), the Completion unit chapter (Error controller) and the Transport format chapter (NAK
// invalid), beside the reference model's predictions of every CQE, byte and event:
//   * B's receive CQEs of the victim QP in RQ order: the good ones with status 0, then the
//     receive WQE the long Send was aimed at with OMR_ERR_LOC_LEN, then one CQE with
//     OMR_ERR_FLUSH for every later posted receive WQE, each naming its RQ index;
//   * A's CQEs of the victim QP: the good ones with status 0, the long Send with
//     OMR_ERR_REM_INV, the messages behind it with OMR_ERR_FLUSH;
//   * one async event on each side (B: QP error, OMR_ERR_LOC_LEN, B's QPN; A: QP error,
//     OMR_ERR_REM_INV, A's QPN) and nothing more in either ring;
//   * the observability counters on the completion unit's error events (Completion unit,
//     Events): on B one report of the responder's source and one queue moved to ERROR, on A one
//     report of requester retransmission's source and one queue moved to ERROR;
//   * both QPs in ERROR with those syndromes (check_states), every background connection's
//     CQEs and data as without the fault, and on each shared CQ every QP's CQEs with
//     increasing WQE indices.
class omr_e2e_rq_flush extends omr_e2e_err_base;
  int unsigned n_recvs;
  int unsigned n_good;
  int unsigned n_behind;
  omr_channel #(omr_cqe) cqe_ch;
  omr_cqe      got[int unsigned][$];  // CQEs seen, by QPN (QPNs of A and B differ)
  int unsigned bad_order;

  function new(string name, omr_env env);
    super.new(name, env);
    n_recvs  = plusarg_int("recvs", 8);
    n_good   = plusarg_int("good", 3);
    n_behind = plusarg_int("behind", 3);
    if (n_good + 2 > n_recvs) error("+recvs must be at least +good + 2");
  endfunction

  // Every CQE the scoreboard polls, by QPN, with the order check per QP and CQ.
  protected task collect();
    omr_cqe      e;
    int unsigned q;
    forever begin
      cqe_ch.get(e);
      q = int'(e.qpn);
      if (got.exists(q) && got[q].size() != 0) begin
        omr_cqe p = got[q][got[q].size()-1];
        bit [15:0] d = e.wqe_idx - p.wqe_idx;
        if (p.cqn == e.cqn && (d == 0 || d[15])) begin
          bad_order++;
          error($sformatf("CQ %0d: QP %0d CQE of WQE index %0d after index %0d", e.cqn, e.qpn,
                          e.wqe_idx, p.wqe_idx));
        end
      end
      got[q].push_back(e);
    end
  endtask

  // Until B's receive completions of connection c are all in.
  task wait_rq_done(omr_e2e_conn c, string what);
    int unsigned n = 0;
    env.wd.set_note(what);
    while (!stall_seen && sb.outstanding_stream(1, 32'(c.qp[1].rq_cqn), c.qp[1].qid, 1'b1) != 0)
    begin
      @(posedge env.core.clk);
      n++;
      if (sb.stalled(stall_cycles) || n > drain_cycles) stalled_now(what);
    end
  endtask

  protected task victim(omr_e2e_conn v);
    omr_wqe      w;
    omr_ref_msg  m;
    int unsigned len [$];
    int unsigned mtu = v.qp[0].mtu();
    int unsigned cap;
    for (int unsigned i = 0; i < n_recvs; i++) begin
      if (i < n_good) begin
        len.push_back(rng.range(1, 2 * mtu));
        if (i % 3 == 1) post_recv_for(v, 1, 0, 0, 1'b0);
        else post_recv_for(v, 1, len[i], rng.range(1, 3), 1'b1);
      end else if (i == n_good) begin
        post_recv_for(v, 1, rng.range(20, 100), 1, 1'b1);
      end else begin
        post_recv_for(v, 1, rng.range(1, 2 * mtu), rng.range(1, 3), 1'b1);
      end
    end
    ring_rq(v, 1);
    for (int unsigned i = 0; i < n_good; i++) begin
      if (i % 3 == 1) w = write_wqe(v, 0, 1'b1, len[i], rng.range(1, 2), 1'b1);
      else w = send_wqe(v, 0, i % 3 == 2, len[i], rng.range(1, 2), 1'b1);
      w.flags = 8'(1 << `OMR_WQF_SIGNALED);
      post(v, 0, w, 1'b0, m);
    end
    ring(v, 0);
    wait_conn_idle(v, 0, "connection 0: the good messages at A");
    wait_rq_done(v, "connection 0: the good messages at B");
    cap     = 32'(v.recvs[1][n_good].cap);
    w       = send_wqe(v, 0, rng.chance(50), cap + rng.range(1, 2 * mtu), rng.range(1, 2), 1'b1);
    w.flags = 8'(1 << `OMR_WQF_SIGNALED);
    post(v, 0, w, 1'b0, m);
    info($sformatf("Send longer than receive WQE %0d (%0d bytes): %s", n_good, cap,
                   m.convert2string()));
    for (int unsigned k = 0; k < n_behind; k++) begin
      if (k % 2 == 0) w = write_wqe(v, 0, 1'b1, rng.range(1, 2 * mtu), 1, 1'b1);
      else w = send_wqe(v, 0, 1'b0, rng.range(1, 300), 1, 1'b1);
      w.flags = 8'(1 << `OMR_WQF_SIGNALED);
      post(v, 0, w, 1'b0, m);
    end
    ring(v, 0);
    wait_events(1, 1, "connection 0: B's QP error event");
    wait_events(0, 1, "connection 0: A's QP error event");
    wait_conn_idle(v, 0, "connection 0: A's error and flush CQEs");
    wait_rq_done(v, "connection 0: B's error and flush CQEs");
  endtask

  // Event slot `slot` of node `node`'s ring: one QP error event with syndrome syn for qid, and
  // the next slot unwritten.
  task check_event(int node, int unsigned qid, bit [7:0] syn);
    byte unsigned b   [$];
    bit    [31:0] ident;
    env.node[node].mem.read_bytes(eq[node].base, `OMR_AEV_BYTES, b);
    ident = {b[`OMR_AEV_ID+3], b[`OMR_AEV_ID+2], b[`OMR_AEV_ID+1], b[`OMR_AEV_ID]};
    void'(check(b[`OMR_AEV_PHASE_BYTE][7] && b[`OMR_AEV_TYPE] == `OMR_AEV_QP_ERROR &&
                    b[`OMR_AEV_SYN] == syn && ident[23:0] == 24'(qid), $sformatf(
                "%s event slot 0: phase %0d type %0d syndrome 0x%02h id %0d, expected QP error 0x%02h of QP %0d",
                env.node[node].label,
                b[`OMR_AEV_PHASE_BYTE][7],
                b[`OMR_AEV_TYPE],
                b[`OMR_AEV_SYN],
                ident,
                syn,
                qid
                )));
    env.node[node].mem.read_bytes(eq[node].base + `OMR_AEV_BYTES, `OMR_AEV_BYTES, b);
    void'(check(!b[`OMR_AEV_PHASE_BYTE][7], $sformatf(
                "%s event slot 1 unwritten (one event only)", env.node[node].label)));
  endtask

  // The victim's CQEs on one side: n_ok with status 0, then one with first_syn, then n_flush
  // with OMR_ERR_FLUSH; for B each names the RQ index of its receive WQE.
  function void check_cqes(int node, omr_e2e_conn v, int unsigned n_ok, bit [7:0] first_syn,
                           int unsigned n_flush);
    int unsigned qid = v.qp[node].qid;
    int unsigned n = n_ok + 1 + n_flush;
    omr_cqe      q   [$];
    bit    [7:0] exp;
    if (got.exists(qid)) q = got[qid];
    void'(check(q.size() == n, $sformatf(
                "%s QP %0d: %0d CQEs, expected %0d (%0d good, 1 error, %0d flushed)",
                env.node[node].label,
                qid,
                q.size(),
                n,
                n_ok,
                n_flush
                )));
    foreach (q[i]) begin
      if (i >= n) break;
      exp = (i < n_ok) ? `OMR_ERR_NONE : (i == n_ok) ? first_syn : `OMR_ERR_FLUSH;
      void'(check(q[i].status == exp, $sformatf(
                  "%s QP %0d CQE %0d: status 0x%02h, expected 0x%02h (%s)",
                  env.node[node].label,
                  qid,
                  i,
                  q[i].status,
                  exp,
                  q[i].convert2string()
                  )));
      if (node == 1)
        void'(check(q[i].wqe_idx == v.recvs[1][i].rq_idx, $sformatf(
                    "B QP %0d CQE %0d: RQ index %0d, expected %0d",
                    qid,
                    i,
                    q[i].wqe_idx,
                    v.recvs[1][i].rq_idx
                    )));
    end
  endfunction

  task check_counters();
    longint unsigned c[4];
    for (int s = 0; s < 2; s++) begin
      env.node[s].fw.ctr_snapshot();
      for (int i = 0; i < 4; i++) env.node[s].fw.ctr_read(i, c[i]);
      void'(check(c[0] == ((s == 1) ? 1 : 0), $sformatf(
                  "%s: error controller reports of the responder's source %0d", env.node[s].label,
                  c[0])));
      void'(check(c[1] == ((s == 0) ? 1 : 0), $sformatf(
                  "%s: error controller reports of requester retransmission's source %0d",
                  env.node[s].label, c[1])));
      void'(check(c[2] == 1, $sformatf(
                  "%s: queues moved to ERROR %0d, expected 1", env.node[s].label, c[2])));
      info($sformatf("%s: reports for a queue already in error dropped: %0d", env.node[s].label,
                     c[3]));
    end
  endtask

  virtual task body();
    omr_e2e_conn v;
    omr_e2e_conn keep[$];
    info($sformatf("RQ flush of %0d receive WQEs beside %0d other connections", n_recvs, n_bg));
    setup_bg();
    connect(1, -1, 1'b0, 0, 1);
    connect_bg();
    v = conns[0];
    for (int s = 0; s < 2; s++) begin
      env.node[s].fw.ctr_select(0, 16 * `OMR_EVU_CQ_ERR + `OMR_ESRC_RESP);
      env.node[s].fw.ctr_select(1, 16 * `OMR_EVU_CQ_ERR + `OMR_ESRC_RETX);
      env.node[s].fw.ctr_select(2, 16 * `OMR_EVU_CQ + 7);
      env.node[s].fw.ctr_select(3, 16 * `OMR_EVU_CQ + 9);
      env.node[s].fw.ctr_snapshot();
    end
    cqe_ch = sb.cqe_pub.subscribe("rq_flush.cqe");
    fork
      collect();
    join_none
    env.wd.set_note("enabling");
    env.enable();
    fork
      background();
      victim(v);
    join
    drain_traffic("RQ flush");
    check_cqes(1, v, n_good, `OMR_ERR_LOC_LEN, n_recvs - n_good - 1);
    check_cqes(0, v, n_good, `OMR_ERR_REM_INV, n_behind);
    check_event(1, v.qp[1].qid, `OMR_ERR_LOC_LEN);
    check_event(0, v.qp[0].qid, `OMR_ERR_REM_INV);
    check_counters();
    void'(check(bad_order == 0, $sformatf("CQEs out of WQE order on a shared CQ: %0d", bad_order)));
    check_states();
    finish_e2e();
  endtask
endclass
