// omr_e2e_send_fault: a Send refused for want of a receive WQE and a Send whose receive SGE
// has a bad lkey, beside queues that stream Sends (+test=send_fault). Specification:
// requirements, Errors (access violations move the QP to the error state and flush its WQEs
// with error CQEs; other QPs keep running) and Transport (RNR NAK with retry); Responder, PSN
// classification (expected, RQ empty: RNR NAK, the packet not consumed) and Failures and
// ordering (a receive-SGE lkey refused: NAK operational, OMR_ERR_LOC_PROT to the error
// controller), RQ flush; Requester retransmission, RNR wait; Completion unit, Error
// controller; Transport format, ACK/NAK syndrome.
// +bg (16) connections stream +msgs (32) Sends each (40% of 64 bytes, the rest 64 bytes to
// two MTUs; a third with immediate), receive WQEs posted at the start, a doorbell after each WQE;
// both MACs paced at the configuration's port rate (+pace=1 on the test lines).
//   connection 0 (RNR): after +fault_at (2,000) cycles A posts a Send with no receive WQE at
//     B and a Write behind it; B posts the receive WQE +post_delay (10,000) cycles later;
//   connection 1 (bad lkey): B posts a receive WQE whose only SGE's lkey has a wrong tag byte
//     and +behind (2) good ones; at +fault_at A posts a Send of two MTUs into it and +behind
//     Sends behind it.
// Checks, beside the scoreboard and the reference model (every CQE, byte and event, the bad
// lkey's CQEs: A's Send OMR_ERR_REM_OP and flush CQEs behind it, B's first receive CQE
// OMR_ERR_LOC_PROT and flush CQEs for the rest):
//   * B sent at least one RNR NAK for connection 0's Send, and the Send and the Write behind
//     it completed with status 0 (A's CQEs);
//   * connection 1: A's QP in ERROR with OMR_ERR_REM_OP, B's in ERROR with OMR_ERR_LOC_PROT
//     (context lines), one QP error event on each side with those syndromes;
//   * every other connection's QPs READY on both sides, every one of their CQEs (A's and B's)
//     with status 0, as many as their messages;
//   * B's RX parser dropped no frame: the MACs are paced at the port rate, and a Send frame
//     of 64 bytes of payload or more takes at least 5.18 core cycles of the wire at 100 Gb/s
//     (142 bytes, Transport format, Frame, plus 20 bytes of preamble and gap), more than the
//     responder's Send figure of one per 5 core cycles (Architecture, Targets and their
//     measurement), four times more at 25 Gb/s;
//   * every ACK at A acknowledges only packets whose data is in B's memory (ack_place_mon).
class omr_e2e_send_fault extends omr_e2e_send_base;
  int unsigned n_bg;
  int unsigned n_msgs;
  int unsigned fault_at;
  int unsigned post_delay;
  int unsigned n_behind;
  int unsigned bg_len [int unsigned] [$];
  bit          bg_imm [int unsigned] [$];

  function new(string name, omr_env env);
    super.new(name, env);
    n_bg       = plusarg_int("bg", 16);
    n_msgs     = plusarg_int("msgs", 32);
    fault_at   = plusarg_int("fault_at", 2000);
    post_delay = plusarg_int("post_delay", 10000);
    n_behind   = plusarg_int("behind", 2);
    if (n_bg + 2 > omr_tb_cfg_pkg::NUM_QP / 2) n_bg = omr_tb_cfg_pkg::NUM_QP / 2 - 2;
  endfunction

  task bg_sender(omr_e2e_conn c);
    omr_wqe     w;
    omr_ref_msg m;
    foreach (bg_len[c.index][k]) begin
      w       = send_wqe(c, 0, bg_imm[c.index][k], bg_len[c.index][k], rng.range(1, 3), 1'b1);
      w.flags = 8'(1 << `OMR_WQF_SIGNALED);
      post_w(c, w, m);
      ring(c, 0);
    end
  endtask

  task rnr_conn(omr_e2e_conn c);
    omr_wqe      w;
    omr_ref_msg  m;
    int unsigned n = rng.range(1, c.qp[0].mtu());
    env.wait_core(fault_at);
    env.wd.set_note("RNR connection: Send and Write");
    w       = send_wqe(c, 0, 1'b0, n, 1, 1'b1);
    w.flags = 8'(1 << `OMR_WQF_SIGNALED);
    post_w(c, w, m);
    w       = write_wqe(c, 0, 1'b0, rng.range(1, 2 * c.qp[0].mtu()), 1, 1'b1);
    w.flags = 8'(1 << `OMR_WQF_SIGNALED);
    post_w(c, w, m);
    ring(c, 0);
    env.wait_core(post_delay);
    env.wd.set_note("RNR connection: the receive WQE");
    post_recv_for(c, 1, n, 1, 1'b1);
    ring_rq(c, 1);
  endtask

  task lkey_conn(omr_e2e_conn c);
    omr_wqe             w;
    omr_wqe             rw = new_wqe(`OMR_WOP_RECV);
    omr_ref_msg         m;
    omr_mr              dmr;
    bit          [15:0] idx;
    int unsigned        n = 2 * c.qp[0].mtu();
    bit          [63:0] rva = dst_area(1, n + 64, 1'b1, dmr);
    rw.flags = 8'h00;
    rw.add_sge(rva, n + 64, {dmr.key() [31:8], dmr.key() [7:0] ^ 8'h5A});
    env.node[1].fw.post_recv(c.qp[1], rw, idx);
    model.post_recv(1, c.qp[1], rw, idx);
    for (int unsigned k = 0; k < n_behind; k++) post_recv_for(c, 1, 512, 1, 1'b1);
    ring_rq(c, 1);
    env.wait_core(fault_at);
    env.wd.set_note("bad-lkey connection: the Sends");
    w       = send_wqe(c, 0, 1'b0, n, 1, 1'b1);
    w.flags = 8'(1 << `OMR_WQF_SIGNALED);
    post_w(c, w, m);
    info($sformatf("bad receive lkey: %s", m.convert2string()));
    for (int unsigned k = 0; k < n_behind; k++) begin
      w       = send_wqe(c, 0, 1'b0, rng.range(1, 512), 1, 1'b1);
      w.flags = 8'(1 << `OMR_WQF_SIGNALED);
      post_w(c, w, m);
    end
    ring(c, 0);
  endtask

  // Slot 0 of node's event ring: a QP error event of qid with syndrome syn; slot 1 empty.
  task check_event(int node, int unsigned qid, bit [7:0] syn);
    byte unsigned b   [$];
    bit    [31:0] ident;
    int unsigned  waited = 0;
    do begin
      env.node[node].mem.read_bytes(eq[node].base, `OMR_AEV_BYTES, b);
      if (b[`OMR_AEV_PHASE_BYTE][7]) break;
      env.wait_core(16);
      waited += 16;
    end while (waited < stall_cycles);
    ident = {b[`OMR_AEV_ID+3], b[`OMR_AEV_ID+2], b[`OMR_AEV_ID+1], b[`OMR_AEV_ID]};
    void'(check(b[`OMR_AEV_PHASE_BYTE][7] && b[`OMR_AEV_TYPE] == `OMR_AEV_QP_ERROR &&
                    b[`OMR_AEV_SYN] == syn && ident[23:0] == 24'(qid), $sformatf(
                "%s event slot 0: phase %0d type %0d syndrome 0x%02h id %0d, expected QP error 0x%02h of QP %0d",
                env.node[node].label, b[`OMR_AEV_PHASE_BYTE][7], b[`OMR_AEV_TYPE],
                b[`OMR_AEV_SYN], ident, syn, qid)));
    env.node[node].mem.read_bytes(eq[node].base + `OMR_AEV_BYTES, `OMR_AEV_BYTES, b);
    void'(check(!b[`OMR_AEV_PHASE_BYTE][7], $sformatf(
                "%s event slot 1 unwritten (one event only)", env.node[node].label)));
  endtask

  // STATE (and ERR_SYN when in error) of QP qid on node against the expectation.
  task check_state(int node, int unsigned qid, bit [7:0] st, bit [7:0] syn);
    bit [`OMR_CTX_LINE_W-1:0] l;
    bit [                7:0] s;
    env.node[node].fw.qp_read_line(qid, l);
    s = l[`OMR_CX_STATE+:8];
    // The segmenter marks a flushed SQ FLUSHED; both mean the error state here.
    if (s == `OMR_QPS_FLUSHED) s = `OMR_QPS_ERROR;
    void'(check(s == st && (st != `OMR_QPS_ERROR || l[`OMR_CX_ERR_SYN+:8] == syn), $sformatf(
                "%s QP %0d: STATE %0d ERR_SYN 0x%02h, expected %0d%s", env.node[node].label, qid,
                l[`OMR_CX_STATE+:8], l[`OMR_CX_ERR_SYN+:8], st,
                (st == `OMR_QPS_ERROR) ? $sformatf(" with 0x%02h", syn) : "")));
  endtask

  virtual task body();
    omr_cq       cq;
    omr_e2e_conn watch  [$];
    omr_frame    fa     [$];
    omr_pkt      p;
    int unsigned n_rnr = 0;
    int unsigned n_drop;
    string       dline;
    omr_cqe      q      [$];
    int unsigned n_bad;
    info($sformatf("Send faults beside %0d connections streaming %0d Sends each", n_bg, n_msgs));
    max_outstanding = 16;
    setup_eq();
    for (int i = 0; i < 2; i++) begin
      make_cq(i, 0, 12, 1'b1, cq);
      make_cq(i, 1, 12, 1'b1, cq);
    end
    connect(n_bg + 2, -1, 1'b0, 0, 1);
    for (int i = 0; i < 2; i++) make_regions(i, 2, 65536, 2, 1 << 21);
    watch = conns;
    fork
      ack_place_mon(watch);
      cqe_mon();
    join_none
    for (int unsigned c = 2; c < conns.size(); c++) begin
      for (int unsigned k = 0; k < n_msgs; k++) begin
        int unsigned n = rng.chance(40) ? 64 : rng.range(64, 2 * conns[c].qp[0].mtu());
        bg_len[c].push_back(n);
        bg_imm[c].push_back(rng.chance(33));
        post_recv_for(conns[c], 1, n, rng.range(1, 2), 1'b1);
      end
      ring_rq(conns[c], 1);
    end
    env.enable();
    fork
      begin
        for (int unsigned c = 2; c < conns.size(); c++) begin
          automatic omr_e2e_conn cc = conns[c];
          fork
            bg_sender(cc);
          join_none
        end
        wait fork;
      end
      rnr_conn(conns[0]);
      lkey_conn(conns[1]);
    join
    drain_traffic("Send faults");
    void'(check(model.rnr_held() == 0, $sformatf(
                "the model still holds %0d messages for a receive WQE", model.rnr_held())));
    // RNR NAKs B sent to connection 0's requester (frames driven into A).
    drain(rx[0], fa);
    foreach (fa[i]) begin
      p = omr_wire::parse(fa[i].data);
      if (p.is_transport && p.opcode == `OMR_OPC_ACK && p.dqpn == 32'(conns[0].qp[0].qid) &&
          p.syndrome[7:5] == `OMR_SYN_CODE_RNR)
        n_rnr++;
    end
    void'(check(n_rnr >= 1, $sformatf("B sent %0d RNR NAKs for connection 0's Send", n_rnr)));
    $display("MEASURE send_fault_rnr_naks_%s %0d frames", omr_tb_cfg_pkg::CFG_NAME, n_rnr);
    // Connection 0's two messages completed with status 0 at A.
    q.delete();
    if (polled.exists(conns[0].qp[0].qid)) q = polled[conns[0].qp[0].qid];
    n_bad = 0;
    foreach (q[i]) if (q[i].status != `OMR_ERR_NONE) n_bad++;
    void'(check(q.size() == 2 && n_bad == 0, $sformatf(
                "RNR connection: %0d CQEs at A (%0d not status 0), expected 2 of status 0",
                q.size(), n_bad)));
    check_event(0, conns[1].qp[0].qid, `OMR_ERR_REM_OP);
    check_event(1, conns[1].qp[1].qid, `OMR_ERR_LOC_PROT);
    check_state(0, conns[1].qp[0].qid, `OMR_QPS_ERROR, `OMR_ERR_REM_OP);
    check_state(1, conns[1].qp[1].qid, `OMR_QPS_ERROR, `OMR_ERR_LOC_PROT);
    for (int unsigned c = 0; c < conns.size(); c++) begin
      if (c == 1) continue;
      for (int s = 0; s < 2; s++) check_state(s, conns[c].qp[s].qid, `OMR_QPS_READY, 8'h00);
    end
    for (int unsigned c = 2; c < conns.size(); c++) begin
      for (int s = 0; s < 2; s++) begin
        q.delete();
        if (polled.exists(conns[c].qp[s].qid)) q = polled[conns[c].qp[s].qid];
        n_bad = 0;
        foreach (q[i]) if (q[i].status != `OMR_ERR_NONE) n_bad++;
        void'(check(q.size() == n_msgs && n_bad == 0, $sformatf(
                    "%s side %0d: %0d CQEs (%0d not status 0), expected %0d of status 0",
                    conns[c].name(), s, q.size(), n_bad, n_msgs)));
      end
    end
    rx_drops(1, n_drop, dline);
    info($sformatf("B's RX parser drops %0d:%s", n_drop, dline));
    void'(check(n_drop == 0, $sformatf(
                "B's RX parser dropped %0d frames with both MACs paced at the port rate:%s",
                n_drop, dline)));
    ack_place_summary();
    finish_e2e();
  endtask
endclass
