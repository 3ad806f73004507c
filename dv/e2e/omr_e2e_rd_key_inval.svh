// omr_e2e_rd_key_inval (+test=rd_key_inval): the responder's read-response key check when
// firmware invalidates the Read's key while the Read is being answered (Responder, Read
// requests, Access check: the generator checks each response packet through the key unit, as
// the key can be invalidated between acceptance and service; a refused packet's frame is
// dropped, a NAK access names it, refusals wait in a four-entry queue and one that finds it
// full is not answered; Key and translation unit, Registers: CMD 1 invalidates key ARG).
// Points (+points, default "0,1,2,3,4,5"): for point k, connection k (QP 5 + k of A to QP 20 +
// k of B, MTU +mtu_code), not told to the reference model (it does not model a key changed
// mid-Read; the frame checker is off), posts a signaled Read of +rsp_pkts (24) MTUs from a
// region of B of its own; once k of its responses have reached A's RX port (k = 0: once its
// READ_REQ has reached B's RX port), B's firmware clears the key entry's valid flag in DRAM
// and writes ARG and CMD 1. The points run one after the other. Checks per point: at least
// one NAK access (0x62) from B for the QP, naming the first PSN of the Read of which no
// response reached A, every NAK from B for the QP a NAK access at or after that PSN and
// within the Read; the Read's CQE on A (opcode READ, wrid, SQ index) with OMR_ERR_REM_ACC and
// no second CQE; A's QP in ERROR (or FLUSHED) with OMR_ERR_REM_ACC; B's QP in ERROR with
// OMR_ERR_REM_ACC or OMR_ERR_AXI_GATHER (the chapter has both the key unit and the TX frame
// builder report the refusal and leaves their order open); one QP error event per point on
// each instance, A's with OMR_ERR_REM_ACC and B's with B's ERR_SYN; a response that reached A
// carried B's bytes (the scoreboard's write check of A's buffer). No bound assertion may
// fire (the runner fails a run that prints one). Then a Write on another connection, checked
// by the scoreboard against the model (other QPs keep running).
class omr_e2e_rd_key_inval extends omr_e2e_base;
  localparam bit [63:0] VA_RD = 64'h0000_6200_0000_0000;
  localparam bit [63:0] VA_BUF = 64'h0000_6180_0000_0000;
  localparam int unsigned QA0 = 5;
  localparam int unsigned QB0 = 20;

  int unsigned rsp_pkts;
  int unsigned mtu_code;
  int unsigned points   [$];

  function new(string name, omr_env env);
    string s;
    int    v;
    super.new(name, env);
    rsp_pkts = plusarg_int("rsp_pkts", 24);
    mtu_code = plusarg_int("mtu_code", int'(`OMR_MTU_256));
    s        = plusarg_str("points", "0,1,2,3,4,5");
    v        = -1;
    for (int i = 0; i <= s.len(); i++) begin
      if (i == s.len() || s[i] == ",") begin
        if (v >= 0) points.push_back(v);
        v = -1;
      end else if (s[i] >= "0" && s[i] <= "9") begin
        v = ((v < 0) ? 0 : 10 * v) + (int'(s[i]) - 48);
      end else begin
        error({"+points: not a list of numbers: ", s});
      end
    end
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

  // The event of ring slot `slot` of `node`: phase, type, syndrome, QPN.
  task read_event(int node, int unsigned slot, output bit ph, output bit [7:0] typ,
                  output bit [7:0] syn, output bit [23:0] qpn);
    byte unsigned b[$];
    env.node[node].mem.read_bytes(eq[node].base + 64'(slot) * `OMR_AEV_BYTES, `OMR_AEV_BYTES, b);
    ph  = b[`OMR_AEV_PHASE_BYTE][7];
    typ = b[`OMR_AEV_TYPE];
    syn = b[`OMR_AEV_SYN];
    qpn = {b[`OMR_AEV_ID+2], b[`OMR_AEV_ID+1], b[`OMR_AEV_ID]};
  endtask

  task run_point(int unsigned k, int unsigned slot, omr_cq cqa);
    omr_fw_agent fa = env.node[0].fw;
    omr_fw_agent fb = env.node[1].fw;
    omr_channel #(omr_frame) a_rx = env.node[0].mac.rx_pub.subscribe(
        $sformatf("%s.a_rx%0d", name, k)
    );
    omr_channel #(omr_frame) b_rx = env.node[1].mac.rx_pub.subscribe(
        $sformatf("%s.b_rx%0d", name, k)
    );
    omr_qp qa;
    omr_qp qb;
    omr_mr bmr;
    omr_mr amr;
    omr_wqe w;
    omr_cqe e;
    omr_frame f;
    omr_pkt p;
    omr_ref_exp_event ev;
    byte unsigned b[$];
    bit got_rsp[int unsigned];
    bit [23:0] nak_psn[$];
    bit [7:0] nak_syn[$];
    bit [15:0] ix;
    bit [23:0] p0 = 24'h00_0300 + 24'(k * 64);
    bit [23:0] first_missing;
    int unsigned mtu = 256 << mtu_code;
    int unsigned len = rsp_pkts * mtu;
    int unsigned n_at_a = 0;
    int unsigned waited = 0;
    int unsigned n_cqe = 0;
    bit req_at_b = 1'b0;
    bit done = 1'b0;
    bit ph;
    bit [7:0] typ;
    bit [7:0] syn;
    bit [23:0] qpn;
    bit [`OMR_CTX_LINE_W-1:0] l;
    longint unsigned ka;
    string t = $sformatf("point %0d", k);

    connect_qps(QA0 + k, QB0 + k, 3'(mtu_code), p0, 24'h00_0900, pd, 0, 1, qa, qb);
    bmr = fb.register_region(
        VA_RD + (64'(k) << 28),
        64'(len + 4096),
        pd,
        8'((1 << `OMR_KR_LOCAL_READ) | (1 << `OMR_KR_REMOTE_READ))
    );
    fill_random(1, bmr, bmr.va, len + 4096, b);
    amr = fa.register_region(
        VA_BUF + (64'(k) << 28),
        64'(len + 4096),
        pd,
        8'((1 << `OMR_KR_LOCAL_READ) | (1 << `OMR_KR_LOCAL_WRITE))
    );
    bmr.read_va(env.node[1].mem, bmr.va + 64'h40, len, b);
    allow_bytes(0, amr, amr.va + 64'h80, b);
    w        = new();
    w.opcode = `OMR_WOP_READ;
    w.flags  = 8'(1 << `OMR_WQF_SIGNALED);
    w.raddr  = bmr.va + 64'h40;
    w.rkey   = bmr.key();
    w.wrid   = 64'h4B49_0000_0000_0000 + 64'(k);
    w.add_sge(amr.va + 64'h80, len, amr.key());
    info($sformatf(
         "%s: Read of %0d bytes (%0d responses), key %0d invalidated after %0d",
         t,
         len,
         rsp_pkts,
         bmr.index,
         k
         ));
    fa.post_send(qa, w, 1'b0, ix);
    fa.ring_sq(qa);

    // The invalidation once k responses reached A (k = 0: once the READ_REQ reached B).
    env.wd.set_note({t, ": responses before the invalidation"});
    while (waited < 100000) begin
      while (b_rx.try_get(
          f
      )) begin
        p = omr_wire::parse(f.data);
        if (p.is_transport && p.opcode == `OMR_OPC_READ_REQ && p.dqpn == 32'(QB0 + k))
          req_at_b = 1'b1;
      end
      while (a_rx.try_get(
          f
      )) begin
        p = omr_wire::parse(f.data);
        if (!p.is_transport || p.dqpn != 32'(QA0 + k)) continue;
        if (omr_ref_pkt_chk::is_rsp_opcode(p.opcode)) begin
          got_rsp[32'(24'(p.psn[23:0]-p0))] = 1'b1;
          n_at_a++;
        end else if (p.opcode == `OMR_OPC_ACK && p.syndrome != `OMR_SYN_ACK) begin
          nak_psn.push_back(p.psn[23:0]);
          nak_syn.push_back(p.syndrome);
        end
      end
      if ((k == 0 && req_at_b) || (k != 0 && n_at_a >= k)) break;
      env.wait_core(1);
      waited++;
    end
    void'(check(
        n_at_a == k,
        $sformatf(
            "%s: %0d responses had reached A at the invalidation (%0d)", t, k, n_at_a)
    ));
    ka = fb.key_base + 64'(bmr.index) * `OMR_KEY_BYTES + 64'(`OMR_KE_FLAGS);
    env.node[1].mem.write8(ka, env.node[1].mem.read8(ka) & ~8'(1 << `OMR_KEF_VALID));
    fb.wr(`OMR_RB_KTU | 24'h004, 32'(bmr.index));
    fb.wr(`OMR_RB_KTU | 24'h000, 32'd1);

    // The Read's CQE on A, then a quiet period for a second one.
    env.wd.set_note({t, ": the Read's CQE on A"});
    waited = 0;
    while (waited < cqe_timeout) begin
      while (a_rx.try_get(
          f
      )) begin
        p = omr_wire::parse(f.data);
        if (!p.is_transport || p.dqpn != 32'(QA0 + k)) continue;
        if (omr_ref_pkt_chk::is_rsp_opcode(p.opcode)) begin
          got_rsp[32'(24'(p.psn[23:0]-p0))] = 1'b1;
          n_at_a++;
        end else if (p.opcode == `OMR_OPC_ACK && p.syndrome != `OMR_SYN_ACK) begin
          nak_psn.push_back(p.psn[23:0]);
          nak_syn.push_back(p.syndrome);
        end
      end
      if (fa.cq_peek(cqa, e)) begin
        fa.poll_cq(cqa, e, 10);
        info({t, ": A ", e.convert2string()});
        n_cqe++;
        if (n_cqe == 1)
          void'(check(
              e.opcode == `OMR_CQE_OPC_READ && e.wrid == w.wrid && e.wqe_idx == ix &&
                          e.qpn == 24'(QA0 + k) && e.status == `OMR_ERR_REM_ACC,
              $sformatf(
                  {
                    "%s: the Read's CQE: opcode %0d wrid 0x%0h index %0d QPN %0d status 0x%02h, ",
                    "expected READ, OMR_ERR_REM_ACC"
                  },
                  t,
                  e.opcode,
                  e.wrid,
                  e.wqe_idx,
                  e.qpn,
                  e.status)
          ));
        else error($sformatf("%s: a second CQE on A: %s", t, e.convert2string()));
        waited = (waited > cqe_timeout - 10000) ? waited : cqe_timeout - 10000;
      end
      env.wait_core(4);
      waited += 4;
    end
    void'(check(n_cqe == 1, $sformatf("%s: one CQE on A for the Read (%0d)", t, n_cqe)));

    // The NAK access of the first PSN no response of which reached A.
    first_missing = p0 + 24'(rsp_pkts);
    for (int unsigned i = 0; i < rsp_pkts; i++) begin
      if (!got_rsp.exists(i)) begin
        first_missing = p0 + 24'(i);
        break;
      end
    end
    info($sformatf(
         "%s: %0d responses reached A, first missing PSN 0x%06h; %0d NAKs",
         t,
         got_rsp.size(),
         first_missing,
         nak_psn.size()
         ));
    void'(check(
        got_rsp.size() < rsp_pkts,
        $sformatf(
            "%s: not every response reached A (%0d of %0d)", t, got_rsp.size(), rsp_pkts)
    ));
    done = 1'b0;
    foreach (nak_psn[i]) begin
      if (nak_syn[i] == `OMR_SYN_NAK_ACC && nak_psn[i] == first_missing) done = 1'b1;
      void'(check(
          nak_syn[i] == `OMR_SYN_NAK_ACC &&
                      24'(nak_psn[i] - first_missing) < 24'(rsp_pkts) &&
                      24'(nak_psn[i] - p0) < 24'(rsp_pkts),
          $sformatf(
              "%s: NAK syndrome 0x%02h PSN 0x%06h: a NAK access within the Read from PSN 0x%06h",
              t,
              nak_syn[i],
              nak_psn[i],
              first_missing)
      ));
    end
    void'(check(done, $sformatf("%s: a NAK access of PSN 0x%06h reached A", t, first_missing)));

    // States and events.
    fa.qp_read_line(QA0 + k, l);
    void'(check(
        (l[`OMR_CX_STATE+:8] == `OMR_QPS_ERROR || l[`OMR_CX_STATE+:8] == `OMR_QPS_FLUSHED)
                    && l[`OMR_CX_ERR_SYN+:8] == `OMR_ERR_REM_ACC,
        $sformatf(
            "%s: A's QP %0d STATE %0d ERR_SYN 0x%02h, expected ERROR with OMR_ERR_REM_ACC",
            t,
            QA0 + k,
            l[`OMR_CX_STATE+:8],
            l[`OMR_CX_ERR_SYN+:8])
    ));
    fb.qp_read_line(QB0 + k, l);
    syn = l[`OMR_CX_ERR_SYN+:8];
    void'(check(
        (l[`OMR_CX_STATE+:8] == `OMR_QPS_ERROR || l[`OMR_CX_STATE+:8] == `OMR_QPS_FLUSHED)
                    && (syn == `OMR_ERR_REM_ACC || syn == `OMR_ERR_AXI_GATHER),
        $sformatf(
            {
              "%s: B's QP %0d STATE %0d ERR_SYN 0x%02h, expected ERROR with ",
              "OMR_ERR_REM_ACC or OMR_ERR_AXI_GATHER"
            },
            t,
            QB0 + k,
            l[`OMR_CX_STATE+:8],
            syn)
    ));
    ev = new(1, `OMR_AEV_QP_ERROR, syn, 32'(QB0 + k), {t, ": B's QP error"});
    model.events.push_back(ev);
    ev = new(0, `OMR_AEV_QP_ERROR, `OMR_ERR_REM_ACC, 32'(QA0 + k), {t, ": A's QP error"});
    model.events.push_back(ev);
    read_event(0, slot, ph, typ, syn, qpn);
    void'(check(
        ph && typ == `OMR_AEV_QP_ERROR && syn == `OMR_ERR_REM_ACC && qpn == 24'(QA0 + k),
        $sformatf(
            "%s: A's event slot %0d: phase %0d type %0d syndrome 0x%02h QPN %0d",
            t,
            slot,
            ph,
            typ,
            syn,
            qpn)
    ));
    read_event(0, slot + 1, ph, typ, syn, qpn);
    void'(check(!ph, $sformatf("%s: A's event slot %0d unwritten (one event)", t, slot + 1)));
    read_event(1, slot, ph, typ, syn, qpn);
    void'(check(
        ph && typ == `OMR_AEV_QP_ERROR && syn == l[`OMR_CX_ERR_SYN+:8] && qpn == 24'(QB0 + k),
        $sformatf(
            "%s: B's event slot %0d: phase %0d type %0d syndrome 0x%02h QPN %0d",
            t,
            slot,
            ph,
            typ,
            syn,
            qpn)
    ));
    read_event(1, slot + 1, ph, typ, syn, qpn);
    void'(check(!ph, $sformatf("%s: B's event slot %0d unwritten (one event)", t, slot + 1)));
  endtask

  virtual task body();
    omr_cq cqa;
    omr_cq cqb;
    info($sformatf("Read key invalidated mid-Read at the responder, points %p", points));
    sb.pkts.ignore = 1'b1;
    setup_eq();
    env.node[0].fw.create_cq(0, 6, 0, cqa);
    env.node[1].fw.create_cq(1, 6, 0, cqb);
    env.enable();
    foreach (points[i]) run_point(points[i], i, cqa);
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
