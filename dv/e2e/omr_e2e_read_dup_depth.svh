// omr_e2e_read_dup_depth (+test=read_dup_depth): a Read within the requester's depth that
// arrives while the responder replays a duplicate of the queue's answered Read (Responder,
// Read requests, Window: firmware sets RD_RESP_DEPTH to the peer's RD_REQ_DEPTH, so a
// requester that keeps at most that many Reads unanswered sends no Read the responder may
// refuse; Architecture, Paths: the read-request table replays duplicate Reads; Requirements,
// Responder: RX never waits on TX). One connection, RD_RESP_DEPTH 1 and RD_REQ_DEPTH 1 on both
// QPs. A posts Read R1 of +rsp_pkts MTUs (+mtu_code; the test lines: 16 responses at MTU 256
// at boot-25g, 100 at MTU 4096 at enclosure-100g) and the test keeps a copy of its READ_REQ.
// Once R1 has completed at A (every response received, its CQE matched), the link delivers the
// copy to B (a resend as a requester's timeout makes it); once +after (2) responses of B's
// replay of R1 have left B's TX port, A posts R2 (+r2_len bytes, 2 responses by default), its
// only Read outstanding. Checks, besides the scoreboard's (both Reads' data and CQEs with
// status 0, every response's fields and payload, repeats included; no async event; both QPs'
// memory): R2's READ_REQ reached B's RX port while B's replay of R1 was still being sent
// (else the case was not reached and the test fails); B sent no NAK for the connection (in
// particular no NAK invalid); B replayed R1 (at least one response sent twice); both QPs READY
// at the end (context STATE). A correct responder answers R2 after the replay or abandons the
// replay, or drops R2 without a NAK and answers its resend (A's retransmit timer).
class omr_e2e_read_dup_depth extends omr_e2e_read_base;
  int unsigned rsp_pkts;
  int          mtu_code;
  int unsigned after;
  int unsigned r2_len;

  function new(string name, omr_env env);
    super.new(name, env);
    rsp_pkts = plusarg_int("rsp_pkts", 16);
    mtu_code = plusarg_int("mtu_code", 0);
    after    = plusarg_int("after", 2);
    r2_len   = plusarg_int("r2_len", 0);
  endfunction

  virtual function void shape_qps(omr_e2e_conn c);
    for (int s = 0; s < 2; s++) begin
      c.qp[s].rd_resp_depth = 4'd1;
      c.qp[s].rd_req_depth  = 4'd1;
    end
  endfunction

  static function bit is_rsp(omr_pkt p);
    return p.is_transport && p.opcode >= `OMR_OPC_READ_RSP_FIRST &&
        p.opcode <= `OMR_OPC_READ_RSP_ONLY;
  endfunction

  virtual task body();
    omr_cq cq;
    omr_e2e_conn c;
    omr_wqe w;
    omr_ref_msg m1;
    omr_ref_msg m2;
    omr_channel #(omr_frame) a_tx = env.node[0].mac.tx_pub.subscribe({name, ".a_tx"});
    omr_channel #(omr_frame) b_tx = env.node[1].mac.tx_pub.subscribe({name, ".b_tx"});
    omr_channel #(omr_frame) b_rx = env.node[1].mac.rx_pub.subscribe({name, ".b_rx"});
    omr_frame f;
    omr_frame req_copy;
    omr_pkt p;
    int unsigned len;
    int unsigned n_rsp1 = 0;
    int unsigned n_replay = 0;
    int replay_at_r2 = -1;
    int unsigned n_nak = 0;
    int unsigned waited;
    bit posted2 = 1'b0;
    bit [`OMR_CTX_LINE_W-1:0] l;
    setup_eq();
    for (int i = 0; i < 2; i++) begin
      make_cq(i, 0, 12, 1'b1, cq);
      make_cq(i, 1, 12, 1'b1, cq);
    end
    connect(1, mtu_code, 1'b0, 0, 1);
    c   = conns[0];
    len = rsp_pkts * c.qp[0].mtu();
    if (r2_len == 0) r2_len = 2 * c.qp[0].mtu();
    for (int i = 0; i < 2; i++) begin
      make_regions(i, 1, 65536, 1, 2 * (len + r2_len) + (1 << 16));
      make_read_regions(i, 1, len + r2_len + 8192);
    end
    env.wd.set_note("enabling");
    env.enable();
    info($sformatf("R1: a Read of %0d bytes (%0d responses), depth 1 on both QPs", len, rsp_pkts));
    w = read_wqe(c, 0, len, 1, 1'b0);
    w.flags |= 8'(1 << `OMR_WQF_SIGNALED);
    post(c, 0, w, 1'b0, m1);
    ring(c, 0);

    // R1 answered and completed at A; its READ_REQ kept.
    env.wd.set_note("R1's responses and CQE");
    wait_conn_idle(c, 0, "R1's completion at A");
    while (a_tx.try_get(
        f
    )) begin
      p = omr_wire::parse(f.data);
      if (p.is_transport && p.opcode == `OMR_OPC_READ_REQ && p.psn[23:0] == m1.first_psn &&
          req_copy == null)
        req_copy = f.copy();
    end
    while (b_tx.try_get(
        f
    )) begin
      p = omr_wire::parse(f.data);
      if (is_rsp(p) && 24'(p.psn[23:0] - m1.first_psn) < 24'(rsp_pkts)) n_rsp1++;
    end
    while (b_rx.try_get(f));
    if (!check(req_copy != null, "R1's READ_REQ seen on A's TX port")) return;
    void'(check(
        n_rsp1 == rsp_pkts,
        $sformatf(
            "B sent R1's %0d responses once before the copy (%0d)", rsp_pkts, n_rsp1)
    ));

    // The copy of R1 to B; R2 once the replay's first responses have left B.
    env.link.deliver_copy(0, req_copy);
    info("R1 complete at A: a copy of its READ_REQ delivered to B");
    env.wd.set_note("B's replay of R1 and R2's READ_REQ at B");
    waited = 0;
    while (!stall_seen && replay_at_r2 < 0) begin
      @(posedge env.core.clk);
      waited++;
      while (b_tx.try_get(
          f
      )) begin
        p = omr_wire::parse(f.data);
        if (p.is_transport && p.opcode == `OMR_OPC_ACK && p.syndrome != `OMR_SYN_ACK) n_nak++;
        if (is_rsp(p) && 24'(p.psn[23:0] - m1.first_psn) < 24'(rsp_pkts)) n_replay++;
      end
      if (!posted2 && n_replay >= after) begin
        info($sformatf("%0d responses of the replay sent: R2 posted", n_replay));
        w = read_wqe(c, 0, r2_len, 1, 1'b0);
        w.flags |= 8'(1 << `OMR_WQF_SIGNALED);
        post(c, 0, w, 1'b1, m2);
        ring(c, 0);
        posted2 = 1'b1;
      end
      while (b_rx.try_get(
          f
      )) begin
        p = omr_wire::parse(f.data);
        if (posted2 && p.is_transport && p.opcode == `OMR_OPC_READ_REQ &&
            p.psn[23:0] == m2.first_psn && replay_at_r2 < 0)
          replay_at_r2 = int'(n_replay);
      end
      if (waited > 200000) stalled_now("B's replay of R1, R2's READ_REQ at B");
    end
    if (replay_at_r2 >= 0)
      info(
          $sformatf(
          "R2's READ_REQ reached B after %0d of R1's %0d replayed responses", replay_at_r2, rsp_pkts
          ));
    void'(check(
        replay_at_r2 >= 0 && replay_at_r2 < int'(rsp_pkts),
        $sformatf(
            "R2's READ_REQ reached B while B's replay of R1 was being sent (%0d of %0d sent)",
            replay_at_r2,
            rsp_pkts)
    ));

    wait_conn_idle(c, 0, "R2's completion at A");
    drain_traffic("a Read during a replay at depth 1");
    while (b_tx.try_get(
        f
    )) begin
      p = omr_wire::parse(f.data);
      if (p.is_transport && p.opcode == `OMR_OPC_ACK && p.syndrome != `OMR_SYN_ACK) begin
        n_nak++;
        error($sformatf(
              "B sent a NAK (syndrome 0x%02h, PSN 0x%06h) on connection 0", p.syndrome, p.psn[23:0]
              ));
      end
    end
    void'(check(n_nak == 0, $sformatf("B sent no NAK (%0d sent)", n_nak)));
    void'(check(
        m1.n_rsp_repeat >= 1, $sformatf("B replayed R1 (%0d responses repeated)", m1.n_rsp_repeat)
    ));
    for (int s = 0; s < 2; s++) begin
      env.node[s].fw.qp_read_line(c.qp[s].qid, l);
      void'(check(
          l[`OMR_CX_STATE+:8] == `OMR_QPS_READY,
          $sformatf(
              "%s QP %0d READY at the end: STATE %0d ERR_SYN 0x%02h",
              env.node[s].label,
              c.qp[s].qid,
              l[`OMR_CX_STATE+:8],
              l[`OMR_CX_ERR_SYN+:8])
      ));
    end
    finish_e2e();
  endtask
endclass
