// omr_e2e_read_place_err (+test=read_place_err): a Read whose local placement fails at the
// requester, followed on its QP by a Write and a Send, and the completion stream that must
// follow (Requirements, Errors: the QP to ERROR and its WQEs flushed with error CQEs;
// Architecture, Errors: the flush from the oldest uncompleted WQE, one CQE with the cause and
// flush CQEs for the rest; DRAM structures: one CQE per WQE, in WQE order; Requester
// retransmission, Read-path limits: a failure on the Read's last response gives the Read its
// code and the next WQE the code again, a failure on an earlier one gives the Read the code).
// QP 5 of A to QP 9 of B (MTU +mtu_code, default 1024 bytes), not told to the reference model:
// the test checks A's CQEs itself (the model does not predict a requester's placement
// failure), and the frame checker is off (sb.pkts.ignore). A posts, rung together: with
// +lead=1 a one-packet Write first, then a signaled Read of +len (3,000) bytes from B into
// one SGE of A, then a one-packet Write and a one-packet Send (B has a receive WQE for it),
// all signaled. The placement fault (+fault):
//   slverr, decerr  the memory model answers the first 64 bytes of the Read's local buffer
//        (the first response's first placement write) with that response; code
//        OMR_ERR_AXI_SCATTER;
//   lkey_rights     the local SGE's region has local read but not local write; code
//        OMR_ERR_LOC_PROT;
//   lkey_tag        the local SGE's key has a wrong tag byte; code OMR_ERR_LOC_PROT.
// +paged=1 puts the local buffer in a paged region (its pages not yet in the page cache).
// +fail_lat=N delays the discovery of the failure by N cycles: the failing write's response
// (slverr, decerr) or the read of the local key's table entry (lkey_*), so that the Read's
// later responses are taken while the failure is still unknown.
// The order at A's RX port is made by link gates (+order): ack_first holds the Read's last
// response until an ACK of the Write behind the Read has reached A, then releases it;
// rsp_first holds B's ACKs of the Write and the Send behind the Read until the Read's last
// response has reached A, then releases them right behind it.
// Checks: exactly one CQE per WQE on A's SQ CQ, in WQE order (each its opcode, wrid, QPN and
// SQ index); the leading Write success; the Read's status the fault's code; the WQE right
// after the Read the code or OMR_ERR_FLUSH; every later one OMR_ERR_FLUSH; no success after
// the error; no second CQE for a WQE within +quiet (20,000) cycles after the last expected
// one; one QP error event on A with the code and QPN 5 (also compared by the scoreboard with
// the event the test declares) and none on B; A's QP in ERROR (or FLUSHED) with ERR_SYN the
// code. Then a Write on another connection, checked by the scoreboard against the model
// (other QPs keep running). A write into the Read's buffer must carry B's bytes (the
// scoreboard's write check, through bytes the test declares as payload that may be written);
// whether the responses after the failing one are placed is not specified and not checked.
class omr_e2e_read_place_err extends omr_e2e_base;
  localparam bit [63:0] VA_SRC = 64'h0000_6100_0000_0000;
  localparam bit [63:0] VA_BUF = 64'h0000_6180_0000_0000;
  localparam bit [63:0] VA_RD = 64'h0000_6200_0000_0000;
  localparam bit [63:0] VA_DST = 64'h0000_6280_0000_0000;
  localparam bit [63:0] VA_RCV = 64'h0000_6300_0000_0000;
  localparam int unsigned QA = 5;
  localparam int unsigned QB = 9;
  localparam int unsigned SMALL = 200;

  string             fault;
  string             order;
  int unsigned       len;
  int unsigned       mtu_code;
  bit                lead;
  bit                paged;
  int unsigned       quiet;
  int unsigned       fail_lat;
  bit          [7:0] code;

  function new(string name, omr_env env);
    super.new(name, env);
    fault    = plusarg_str("fault", "slverr");
    order    = plusarg_str("order", "ack_first");
    len      = plusarg_int("len", 3000);
    mtu_code = plusarg_int("mtu_code", int'(`OMR_MTU_1024));
    lead     = plusarg_int("lead", 0) != 0;
    paged    = plusarg_int("paged", 0) != 0;
    quiet    = plusarg_int("quiet", 20000);
    fail_lat = plusarg_int("fail_lat", 0);
    case (fault)
      "slverr", "decerr": code = `OMR_ERR_AXI_SCATTER;
      "lkey_rights", "lkey_tag": code = `OMR_ERR_LOC_PROT;
      default: error({"+fault: unknown fault ", fault});
    endcase
    if (order != "ack_first" && order != "rsp_first") error({"+order: unknown order ", order});
  endfunction

  // Bytes b at va of region mr on `node` that the block may write (with these values), not
  // compared at the end: the scoreboard's write check then accepts those writes only.
  function void allow_bytes(int node, omr_mr mr, bit [63:0] va, const ref byte unsigned b[$]);
    longint unsigned pa;
    foreach (b[i]) begin
      pa                      = mr.va2pa(va + 64'(i));
      model.exp_mem[node][pa] = b[i];
      model.kind[node][pa]    = 2'd1;
    end
  endfunction

  // A one-packet Write (SMALL bytes) or Send from A's source region.
  function omr_wqe small_wqe(bit send, omr_mr smr, omr_mr dmr, bit [63:0] off, bit [63:0] wrid);
    omr_wqe w = new();
    w.opcode = send ? `OMR_WOP_SEND : `OMR_WOP_WRITE;
    w.flags  = 8'(1 << `OMR_WQF_SIGNALED);
    w.wrid   = wrid;
    if (!send) begin
      w.raddr = VA_DST + off;
      w.rkey  = dmr.key();
    end
    w.add_sge(VA_SRC + off, SMALL, smr.key());
    return w;
  endfunction

  // A's frames in: the first ACK of PSN lo .. hi (seen), the Read's last response (seen).
  task watch_a_rx(omr_channel#(omr_frame) ch, bit [23:0] lo, bit [23:0] hi, bit [23:0] last,
                  ref bit ack_seen, ref bit last_seen);
    omr_frame f;
    omr_pkt   p;
    while (ch.try_get(
        f
    )) begin
      p = omr_wire::parse(f.data);
      if (!p.is_transport || p.dqpn != 32'(QA)) continue;
      if (p.opcode == `OMR_OPC_ACK && p.syndrome == `OMR_SYN_ACK &&
          24'(p.psn[23:0] - lo) <= 24'(hi - lo)) begin
        if (!ack_seen) info($sformatf("ACK of PSN 0x%06h reached A", p.psn[23:0]));
        ack_seen = 1'b1;
      end
      if ((p.opcode == `OMR_OPC_READ_RSP_LAST || p.opcode == `OMR_OPC_READ_RSP_ONLY) &&
          p.psn[23:0] == last) begin
        if (!last_seen) info($sformatf("the Read's last response (PSN 0x%06h) reached A", last));
        last_seen = 1'b1;
      end
    end
  endtask

  task check_event(int node, bit expect_one, bit [23:0] qpn);
    byte unsigned        b     [$];
    bit           [31:0] ident;
    env.node[node].mem.read_bytes(eq[node].base, `OMR_AEV_BYTES, b);
    ident = {b[`OMR_AEV_ID+3], b[`OMR_AEV_ID+2], b[`OMR_AEV_ID+1], b[`OMR_AEV_ID]};
    if (expect_one)
      void'(check(
          b[`OMR_AEV_PHASE_BYTE][7] && b[`OMR_AEV_TYPE] == `OMR_AEV_QP_ERROR &&
                      b[`OMR_AEV_SYN] == code && ident[23:0] == qpn,
          $sformatf(
              {
                "%s event slot 0: phase %0d type %0d syndrome 0x%02h id %0d, ",
                "expected QP error 0x%02h of QP %0d"
              },
              env.node[node].label,
              b[`OMR_AEV_PHASE_BYTE][7],
              b[`OMR_AEV_TYPE],
              b[`OMR_AEV_SYN],
              ident,
              code,
              qpn)
      ));
    else
      void'(check(
          !b[`OMR_AEV_PHASE_BYTE][7],
          $sformatf(
              "%s event slot 0 unwritten (no event)", env.node[node].label)
      ));
    env.node[node].mem.read_bytes(eq[node].base + `OMR_AEV_BYTES, `OMR_AEV_BYTES, b);
    void'(check(
        !b[`OMR_AEV_PHASE_BYTE][7],
        $sformatf(
            "%s event slot 1 unwritten (at most one event)", env.node[node].label)
    ));
  endtask

  virtual task body();
    omr_fw_agent fa = env.node[0].fw;
    omr_fw_agent fb = env.node[1].fw;
    omr_channel #(omr_frame) a_rx = env.node[0].mac.rx_pub.subscribe({name, ".a_rx"});
    omr_cq cqa;
    omr_cq cqb;
    omr_qp qa;
    omr_qp qb;
    omr_mr smr;
    omr_mr bmr;
    omr_mr rmr;
    omr_mr dmr;
    omr_mr vmr;
    omr_wqe wq[$];
    omr_wqe w;
    omr_wqe rw;
    bit [15:0] idx[$];
    bit [15:0] ix;
    byte unsigned b[$];
    byte unsigned rsrc[$];
    omr_cqe got[$];
    omr_cqe e;
    bit [23:0] p0 = 24'h00_0100;
    bit [23:0] rd_psn;
    bit [23:0] rd_last;
    int rd_pos;
    int unsigned npk;
    int gate[$];
    bit ack_seen;
    bit last_seen;
    int unsigned waited;
    int unsigned mtu = 256 << mtu_code;
    bit [7:0] rights;
    bit [31:0] lkey;
    bit failed;
    omr_ref_exp_event ev;
    bit [`OMR_CTX_LINE_W-1:0] l;

    info($sformatf(
         "Read placement failure %s, %0d bytes, order %s%s%s",
         fault,
         len,
         order,
         opt(
             lead, ", a Write before the Read"
         ),
         opt(
             paged, ", paged buffer"
         )
         ));
    sb.pkts.ignore = 1'b1;
    setup_eq();
    fa.create_cq(0, 6, 0, cqa);
    fb.create_cq(1, 6, 0, cqb);
    connect_qps(QA, QB, 3'(mtu_code), p0, 24'h00_0800, pd, 0, 1, qa, qb);

    // A: the source of the Writes and the Send; the Read's local buffer (its region without
    // local write for lkey_rights). B: the Read's source, the Writes' target, the receive
    // buffer.
    smr = fa.register_region(VA_SRC, 64'h4000, pd, 8'(1 << `OMR_KR_LOCAL_READ));
    fill_random(0, smr, VA_SRC, 32'h4000, b);
    rights = (fault == "lkey_rights") ? 8'(1 << `OMR_KR_LOCAL_READ) :
        8'((1 << `OMR_KR_LOCAL_READ) | (1 << `OMR_KR_LOCAL_WRITE));
    vmr = fa.register_region(VA_BUF, 64'(len + 8192), pd, rights, paged);
    b.delete();
    repeat (len + 8192) b.push_back(GUARD_BYTE);
    vmr.write_va(env.node[0].mem, VA_BUF, b);
    bmr = fb.register_region(VA_RD, 64'(len + 8192), pd,
                             8'((1 << `OMR_KR_LOCAL_READ) | (1 << `OMR_KR_REMOTE_READ)));
    fill_random(1, bmr, VA_RD, len + 8192, b);
    dmr = fb.register_region(VA_DST, 64'h4000, pd,
                             8'((1 << `OMR_KR_REMOTE_WRITE) | (1 << `OMR_KR_LOCAL_WRITE)));
    rmr = fb.register_region(VA_RCV, 64'h1000, pd, 8'(1 << `OMR_KR_LOCAL_WRITE));

    // The Read: B's bytes from VA_RD + 0x40 into A's buffer at VA_BUF + 0x80.
    bmr.read_va(env.node[1].mem, VA_RD + 64'h40, len, rsrc);
    allow_bytes(0, vmr, VA_BUF + 64'h80, rsrc);
    lkey = (fault == "lkey_tag") ? {vmr.key() [31:8], vmr.key() [7:0] ^ 8'h5A} : vmr.key();
    if (fault == "slverr" || fault == "decerr") begin
      longint unsigned pa = vmr.va2pa(VA_BUF + 64'h80);
      void'(env.node[0].mem.add_err_range(
          pa, pa + 64, (fault == "slverr") ? `OMR_AXI_RESP_SLVERR : `OMR_AXI_RESP_DECERR, 1'b0, 1'b1
      ));
      if (fail_lat != 0) void'(env.node[0].mem.add_lat_range(pa, pa + 64, 0, fail_lat));
    end else if (fail_lat != 0) begin
      longint unsigned ka = fa.key_base + 64'(vmr.index) * `OMR_KEY_BYTES;
      void'(env.node[0].mem.add_lat_range(ka, ka + `OMR_KEY_BYTES, fail_lat, 0));
    end

    // The Writes' and the Send's bytes at B.
    for (int k = 0; k < 3; k++) begin
      smr.read_va(env.node[0].mem, VA_SRC + 64'(k * 512), SMALL, b);
      if (k < 2) allow_bytes(1, dmr, VA_DST + 64'(k * 512), b);
      else allow_bytes(1, rmr, VA_RCV, b);
    end
    rw        = new();
    rw.opcode = `OMR_WOP_RECV;
    rw.wrid   = 64'h5243_0000_0000_0001;
    rw.add_sge(VA_RCV, 1024, rmr.key());
    fb.post_recv(qb, rw, ix);
    fb.ring_rq(qb);
    env.enable();

    if (lead) wq.push_back(small_wqe(1'b0, smr, dmr, 0, 64'h5752_0000_0000_0000));
    w        = new();
    w.opcode = `OMR_WOP_READ;
    w.flags  = 8'(1 << `OMR_WQF_SIGNALED);
    w.raddr  = VA_RD + 64'h40;
    w.rkey   = bmr.key();
    w.wrid   = 64'h5244_0000_0000_0001;
    w.add_sge(VA_BUF + 64'h80, len, lkey);
    rd_pos = wq.size();
    wq.push_back(w);
    wq.push_back(small_wqe(1'b0, smr, dmr, 512, 64'h5752_0000_0000_0002));
    wq.push_back(small_wqe(1'b1, smr, dmr, 1024, 64'h5345_0000_0000_0003));
    npk     = (len + mtu - 1) / mtu;
    rd_psn  = p0 + 24'(lead);
    rd_last = rd_psn + 24'(npk - 1);
    if (order == "ack_first") begin
      gate.push_back(env.link.add_gate(1, QA, omr_link_model::DROP_DATA, int'(rd_last), 0, 1));
    end else begin
      gate.push_back(env.link.add_gate(1, QA, omr_link_model::DROP_ACK, int'(24'(rd_last + 24'd1))
                     ));
      gate.push_back(env.link.add_gate(1, QA, omr_link_model::DROP_ACK, int'(24'(rd_last + 24'd2))
                     ));
    end
    foreach (wq[i]) begin
      fa.post_send(qa, wq[i], 1'b0, ix);
      idx.push_back(ix);
    end
    fa.ring_sq(qa);

    // The order at A's RX port.
    env.wd.set_note({"the order at A's RX port (", order, ")"});
    waited = 0;
    while (waited < 100000) begin
      watch_a_rx(a_rx, rd_last + 24'd1, rd_last + 24'd2, rd_last, ack_seen, last_seen);
      if (order == "ack_first" && ack_seen) break;
      if (order == "rsp_first" && last_seen) break;
      env.wait_core(1);
      waited++;
    end
    if (order == "ack_first") begin
      void'(check(
          ack_seen && !last_seen,
          "an ACK of the Write behind the Read reached A before the Read's last response"
      ));
      waited = 0;
      while (env.link.gate_held(
          gate[0]
      ) == 0 && waited < 100000) begin
        env.wait_core(1);
        waited++;
      end
      void'(check(env.link.gate_held(gate[0]) == 1, "the Read's last response held by the gate"));
    end else begin
      void'(check(last_seen && !ack_seen,
                  "the Read's last response reached A before the ACKs behind it"));
    end
    foreach (gate[i]) begin
      env.link.release_gate(gate[i]);
      env.link.end_drop(gate[i]);
    end
    // The event the test expects (the scoreboard compares the ring with it).
    ev = new(0, `OMR_AEV_QP_ERROR, code, 32'(QA), "QP error of the Read's placement failure");
    model.events.push_back(ev);

    // Every CQE of A's SQ CQ until quiet cycles pass with none after the last expected one.
    env.wd.set_note("A's CQEs");
    waited = 0;
    while (1) begin
      if (fa.cq_peek(cqa, e)) begin
        fa.poll_cq(cqa, e, 10);
        info({"A: ", e.convert2string()});
        got.push_back(e);
        waited = 0;
        continue;
      end
      env.wait_core(8);
      waited += 8;
      if (got.size() >= wq.size() && waited >= quiet) break;
      if (waited >= cqe_timeout) break;
    end

    // One CQE per WQE, in WQE order; no success after the error.
    void'(check(
        got.size() == wq.size(),
        $sformatf(
            "A's SQ CQ: %0d CQEs for %0d WQEs (one per WQE)", got.size(), wq.size())
    ));
    failed = 1'b0;
    foreach (got[k]) begin
      string t = $sformatf(
          "A's CQE %0d (SQ index %0d status 0x%02h)", k, got[k].wqe_idx, got[k].status
      );
      if (k >= wq.size()) begin
        int unsigned first = wq.size();
        foreach (idx[j]) if (idx[j] == got[k].wqe_idx && first == wq.size()) first = j;
        error($sformatf("%s: a second CQE for WQE %0d", t, first));
        continue;
      end
      void'(check(
          got[k].wqe_idx == idx[k] && got[k].wrid == wq[k].wrid && got[k].qpn == 24'(QA),
          $sformatf(
              "%s: SQ index %0d wrid 0x%0h QPN %0d, expected WQE %0d (index %0d)",
              t,
              got[k].wqe_idx,
              got[k].wrid,
              got[k].qpn,
              k,
              idx[k])
      ));
      void'(check(
          got[k].opcode == ((wq[k].opcode == `OMR_WOP_READ) ? `OMR_CQE_OPC_READ :
                                    (wq[k].opcode == `OMR_WOP_SEND) ? `OMR_CQE_OPC_SEND :
                                    `OMR_CQE_OPC_WRITE),
          $sformatf(
              "%s: opcode %0d", t, got[k].opcode)
      ));
      if (k < rd_pos) begin
        void'(check(got[k].status == `OMR_ERR_NONE, {t, ": success before the Read"}));
      end else if (k == rd_pos) begin
        void'(check(got[k].status == code,
                    $sformatf("%s: the Read's status, expected 0x%02h", t, code)));
      end else if (k == rd_pos + 1) begin
        void'(check(
            got[k].status == code || got[k].status == `OMR_ERR_FLUSH,
            $sformatf(
                "%s: the WQE after the Read: 0x%02h or OMR_ERR_FLUSH", t, code)
        ));
      end else begin
        void'(check(got[k].status == `OMR_ERR_FLUSH, {t, ": OMR_ERR_FLUSH"}));
      end
      if (failed) void'(check(got[k].status != `OMR_ERR_NONE, {t, ": no success after the error"}));
      if (got[k].status != `OMR_ERR_NONE) failed = 1'b1;
    end
    for (int k = got.size(); k < wq.size(); k++)
      error($sformatf("no CQE for WQE %0d (SQ index %0d)", k, idx[k]));

    // The event, the QP's state.
    check_event(0, 1'b1, 24'(QA));
    check_event(1, 1'b0, 24'(QB));
    fa.qp_read_line(QA, l);
    void'(check(
        (l[`OMR_CX_STATE+:8] == `OMR_QPS_ERROR || l[`OMR_CX_STATE+:8] == `OMR_QPS_FLUSHED)
                    && l[`OMR_CX_ERR_SYN+:8] == code,
        $sformatf(
            "A's QP %0d: STATE %0d ERR_SYN 0x%02h, expected ERROR or FLUSHED with 0x%02h",
            QA,
            l[`OMR_CX_STATE+:8],
            l[`OMR_CX_ERR_SYN+:8],
            code)
    ));
    other_qp();
    finish_e2e();
  endtask

  // Other QPs keep running (Requirements, Errors): a Write on a connection of its own, checked
  // by the scoreboard against the model (CQE, B's memory, every frame from now on).
  task other_qp();
    omr_cq      cq;
    omr_wqe     w;
    omr_ref_msg m;
    sb.pkts.ignore = 1'b0;
    for (int i = 0; i < 2; i++) begin
      make_cq(i, 2, 6, 1'b1, cq);
      make_cq(i, 3, 6, 1'b1, cq);
      make_regions(i, 1, 65536, 1, 65536);
    end
    connect(1, int'(`OMR_MTU_1024), 1'b0, 2, 3);
    w = write_wqe(conns[0], 0, 1'b0, 3000, 2, 1'b1);
    w.flags |= 8'(1 << `OMR_WQF_SIGNALED);
    post(conns[0], 0, w, 1'b0, m);
    ring(conns[0], 0);
    drain_traffic("a Write on another connection");
  endtask
endclass
