// omr_e2e_err_source: one error source of the Completion unit chapter (Error sources) with
// every check the chapter's promise asks for (+source=NAME). On connection 0, two good Writes
// (completed), then the faulty message and +behind (default 2) Writes behind it, rung
// together; +bg connections (default 16) carry Writes and Sends throughout on A's CQ 0 and B's
// CQ 1, the victim's CQs too. Sources:
//   lkey_bounds, lkey_pd, lkey_tag, lkey_rights  a 2-MTU Write whose only SGE's lkey fails at
//        A (SGE past the region's end, region of another PD, wrong tag byte, region without
//        local read): A's QP to ERROR with OMR_ERR_LOC_PROT (Key and translation unit, Checks
//        and syndromes);
//   rkey_bounds, rkey_pd, rkey_tag, rkey_rights  a 2-MTU Write whose rkey fails at B (the
//        region ends inside packet 1, another PD, wrong tag byte, no remote write): NAK
//        access, A's QP to ERROR with OMR_ERR_REM_ACC, B's with its own syndrome;
//   recv_lkey  a Send into a receive WQE whose SGE lkey has a wrong tag byte: NAK operational,
//        A's QP to ERROR with OMR_ERR_REM_OP, B's with OMR_ERR_LOC_PROT, B's RQ flushed;
//   rnr_exhaust  a Send with no receive WQE ever posted, RNR_LIM 2: A's QP to ERROR with
//        OMR_ERR_RNR_RETRY;
//   gather_decerr  DECERR in the middle of packet 2 of a 4-MTU Write's gather: OMR_ERR_AXI_GATHER;
//   ctx_fill_decerr  DECERR on the first read of the QP's context line, the Write posted
//        then: a QP broken event (OMR_ERR_CTX_FILL), no CQE for it, nothing flushed.
// Checks, beside the reference model's prediction of every CQE, byte and event: A's CQEs of
// the victim in order (two good, then the source's syndrome, then OMR_ERR_FLUSH for every WQE
// behind; none for ctx_fill_decerr); one event on A (QP error with the syndrome, or QP broken)
// and, where B's QP fails too, one on B; the observability counters on the completion unit's
// error events (the error controller's reports of the source's unit, at least one for a local
// key violation, which may report once per failed piece and packet; queues moved to ERROR or
// reported broken; every report taken ends as one of those or as a dropped report for a queue
// already in error: Completion unit, Events, Error controller) on both instances; STATE and ERR_SYN of every QP
// (the broken one left out); WQE order per QP on the shared CQs.
class omr_e2e_err_source extends omr_e2e_rq_flush;
  string       source;
  bit    [7:0] syn_a;
  bit    [7:0] syn_b;
  bit          b_fails;
  bit          broken;
  int          src_a;
  int          src_b;

  function new(string name, omr_env env);
    super.new(name, env);
    source   = plusarg_str("source", "lkey_bounds");
    n_behind = plusarg_int("behind", 2);
    src_b    = -1;
    case (source)
      "lkey_bounds", "lkey_pd", "lkey_tag", "lkey_rights": begin
        syn_a = `OMR_ERR_LOC_PROT;
        src_a = `OMR_ESRC_KTU;
      end
      "rkey_bounds", "rkey_pd", "rkey_tag", "rkey_rights": begin
        syn_a   = `OMR_ERR_REM_ACC;
        syn_b   = `OMR_ERR_REM_ACC;
        b_fails = 1'b1;
        src_a   = `OMR_ESRC_RETX;
        src_b   = `OMR_ESRC_RESP;
      end
      "recv_lkey": begin
        syn_a   = `OMR_ERR_REM_OP;
        syn_b   = `OMR_ERR_LOC_PROT;
        b_fails = 1'b1;
        src_a   = `OMR_ESRC_RETX;
        src_b   = `OMR_ESRC_RESP;
      end
      "rnr_exhaust": begin
        syn_a = `OMR_ERR_RNR_RETRY;
        src_a = `OMR_ESRC_RETX;
      end
      "gather_decerr": begin
        syn_a = `OMR_ERR_AXI_GATHER;
        src_a = `OMR_ESRC_TXB;
      end
      "ctx_fill_decerr": begin
        syn_a  = `OMR_ERR_CTX_FILL;
        src_a  = `OMR_ESRC_CTX;
        broken = 1'b1;
      end
      default: error({"+source: unknown ", source});
    endcase
  endfunction

  // The faulty message on connection c, posted (not rung).
  protected task faulty(omr_e2e_conn c);
    string               kind = source.substr(5, source.len() - 1);
    omr_fw_agent         fa = env.node[0].fw;
    omr_fw_agent         fb = env.node[1].fw;
    omr_mr               mr;
    omr_mr               dmr;
    omr_wqe              w;
    omr_ref_msg          m;
    omr_axi_err_range    r;
    byte unsigned        b                                            [$];
    int unsigned         mtu = c.qp[0].mtu();
    int unsigned         n = 2 * mtu;
    bit           [15:0] rpd = pd;
    bit           [ 7:0] rights;
    int unsigned         rlen = n + 256;
    bit           [63:0] va;
    longint unsigned     a;
    if (source.substr(0, 3) == "lkey") begin
      rights = 8'(1 << `OMR_KR_LOCAL_READ);
      case (kind)
        "bounds": rlen = n / 2;
        "pd":     rpd = pd ^ 16'h0101;
        "rights": rights = 8'(1 << `OMR_KR_LOCAL_WRITE);
        default:  ;
      endcase
      va = 64'h0000_6300_0000_0000 + 64'(rng.range(0, 4095));
      mr = fa.register_region(va, 64'(rlen), rpd, rights);
      fill_random(0, mr, mr.va, (rlen < n) ? rlen : n, b);
      w       = new_wqe(`OMR_WOP_WRITE);
      w.raddr = dst_area(1, n, 1'b1, dmr);
      w.rkey  = dmr.key();
      w.add_sge(mr.va, n, (kind == "tag") ? {mr.key() [31:8], mr.key() [7:0] ^ 8'h5A} : mr.key());
    end else if (source.substr(0, 3) == "rkey") begin
      rights = 8'(1 << `OMR_KR_REMOTE_WRITE);
      case (kind)
        "bounds": rlen = mtu + 40;
        "pd":     rpd = pd ^ 16'h0101;
        "rights": rights = 8'(1 << `OMR_KR_LOCAL_WRITE) | 8'(1 << `OMR_KR_REMOTE_READ);
        default:  ;
      endcase
      va = 64'h0000_6400_0000_0000 + 64'(rng.range(0, 4095));
      mr = fb.register_region(va, 64'(rlen), rpd, rights);
      repeat (n + 2 * GUARD) b.push_back(GUARD_BYTE);
      foreach (b[i]) env.node[1].mem.write8(mr.pa - GUARD64 + 64'(i), b[i]);
      model.track_pa(1, mr.pa - GUARD64, n + 2 * GUARD, {"target of the ", source, " Write"});
      w       = new_wqe(`OMR_WOP_WRITE);
      w.raddr = mr.va;
      w.rkey  = (kind == "tag") ? {mr.key() [31:8], mr.key() [7:0] ^ 8'h5A} : mr.key();
      add_src_sges(w, 0, n, 1, 1'b1);
    end else if (source == "recv_lkey") begin
      omr_wqe      rw = new_wqe(`OMR_WOP_RECV);
      bit   [15:0] idx;
      bit   [63:0] rva = dst_area(1, n + 64, 1'b1, dmr);
      rw.flags = 8'h00;
      rw.add_sge(rva, n + 64, {dmr.key() [31:8], dmr.key() [7:0] ^ 8'h5A});
      fb.post_recv(c.qp[1], rw, idx);
      model.post_recv(1, c.qp[1], rw, idx);
      ring_rq(c, 1);
      w = send_wqe(c, 0, 1'b0, n, 1, 1'b1);
    end else if (source == "rnr_exhaust") begin
      w = send_wqe(c, 0, 1'b0, n, 1, 1'b1);
    end else if (source == "gather_decerr") begin
      post_gather_err(c, 1'b0, `OMR_AXI_RESP_DECERR, 1);
      return;
    end else begin
      a = fa.ctx_base + 64'(c.qp[0].qid) * `OMR_CTX_BYTES;
      fa.qp_cmd(`OMR_QPC_FLUSH, c.qp[0].qid);
      env.wait_core(2000);
      fa.qp_cmd(`OMR_QPC_INVAL, c.qp[0].qid);
      r = env.node[0].mem.add_err_range(a, a + `OMR_CTX_BYTES, `OMR_AXI_RESP_DECERR, 1'b1, 1'b0);
      r.max_hits = 1;
      model.add_ctx_fill_err(0, c.qp[0].qid);
      w = write_wqe(c, 0, 1'b0, rng.range(1, 2 * mtu), 1, 1'b1);
    end
    w.flags = 8'(1 << `OMR_WQF_SIGNALED);
    post(c, 0, w, 1'b0, m);
    info($sformatf("%s: %s", source, m.convert2string()));
  endtask

  protected task victim(omr_e2e_conn v);
    omr_wqe     w;
    omr_ref_msg m;
    good_writes(v, 2, "connection 0: good Writes before the fault");
    faulty(v);
    if (!broken) begin
      for (int unsigned k = 0; k < n_behind; k++) begin
        w       = write_wqe(v, 0, 1'b0, rng.range(1, 300), 1, 1'b0);
        w.flags = 8'(1 << `OMR_WQF_SIGNALED);
        post(v, 0, w, 1'b0, m);
      end
    end
    if (source == "rnr_exhaust") model.expect_rnr_exhaust(0, v.qp[0]);
    ring(v, 0);
    wait_events(0, 1, "connection 0: A's event");
    if (b_fails) wait_events(1, 1, "connection 0: B's event");
    if (!broken) wait_conn_idle(v, 0, "connection 0: A's error and flush CQEs");
    if (b_fails) wait_rq_done(v, "connection 0: B's receive CQEs");
  endtask

  task check_event_of(int node, int unsigned qid, bit [7:0] typ, bit [7:0] syn);
    byte unsigned b[$];
    bit    [31:0] ident;
    env.node[node].mem.read_bytes(eq[node].base, `OMR_AEV_BYTES, b);
    ident = {b[`OMR_AEV_ID+3], b[`OMR_AEV_ID+2], b[`OMR_AEV_ID+1], b[`OMR_AEV_ID]};
    void'(check(b[`OMR_AEV_PHASE_BYTE][7] && b[`OMR_AEV_TYPE] == typ && b[`OMR_AEV_SYN] == syn &&
                    ident[23:0] == 24'(qid), $sformatf(
                "%s event slot 0: phase %0d type %0d syndrome 0x%02h id %0d, expected type %0d 0x%02h of QP %0d",
                env.node[node].label,
                b[`OMR_AEV_PHASE_BYTE][7],
                b[`OMR_AEV_TYPE],
                b[`OMR_AEV_SYN],
                ident,
                typ,
                syn,
                qid
                )));
    env.node[node].mem.read_bytes(eq[node].base + `OMR_AEV_BYTES, `OMR_AEV_BYTES, b);
    void'(check(!b[`OMR_AEV_PHASE_BYTE][7], $sformatf(
                "%s event slot 1 unwritten (one event only)", env.node[node].label)));
  endtask

  // Counters 0 .. 6: the error controller's reports per source; 7: queues moved to ERROR;
  // 8: queues reported broken; 9: reports for a queue already in error, dropped. Every report
  // the error controller takes ends in exactly one of 7, 8 and 9 (Completion unit, Error
  // controller), so the reports of all sources add up to their sum. A failed WQE may give more
  // than one report (Completion unit, Error sources: reports per failure): a local key violation
  // one per failed gather piece and one of the TX frame builder per marked packet dropped, the
  // broken queue's service one for its failed context read; the first moves the queue to ERROR
  // with its syndrome, the rest are dropped.
  task check_source_counters();
    longint unsigned c[10];
    longint unsigned e;
    longint unsigned sum;
    for (int s = 0; s < 2; s++) begin
      int src = (s == 0) ? src_a : src_b;
      env.node[s].fw.ctr_snapshot();
      for (int i = 0; i < 10; i++) env.node[s].fw.ctr_read(i, c[i]);
      sum = 0;
      for (int i = 0; i < 7; i++) begin
        sum += c[i];
        e = (i == src) ? 1 : 0;
        if (source.substr(0, 3) == "lkey" && i == src) begin
          void'(check(c[i] >= 1, $sformatf(
                      "%s: error controller reports of source %0d: %0d, expected at least 1",
                      env.node[s].label, i, c[i])));
          continue;
        end
        if ((source.substr(0, 3) == "lkey" && i == `OMR_ESRC_TXB) ||
            (broken && i == `OMR_ESRC_SEG)) begin
          continue;
        end
        void'(check(c[i] == e, $sformatf(
                    "%s: error controller reports of source %0d: %0d, expected %0d",
                    env.node[s].label, i, c[i], e)));
      end
      e = (s == 0) ? ((broken) ? 0 : 1) : (b_fails ? 1 : 0);
      void'(check(c[7] == e, $sformatf(
                  "%s: queues moved to ERROR %0d, expected %0d", env.node[s].label, c[7], e)));
      e = (s == 0 && broken) ? 1 : 0;
      void'(check(c[8] == e, $sformatf(
                  "%s: queues reported broken %0d, expected %0d", env.node[s].label, c[8], e)));
      void'(check(sum == c[7] + c[8] + c[9], $sformatf(
                  "%s: %0d reports taken, %0d moved to ERROR + %0d broken + %0d dropped",
                  env.node[s].label, sum, c[7], c[8], c[9])));
    end
  endtask

  virtual task body();
    omr_e2e_conn v;
    omr_e2e_conn keep[$];
    info($sformatf("error source %s beside %0d other connections", source, n_bg));
    setup_bg();
    connect(1, -1, 1'b0, 0, 1);
    connect_bg();
    v = conns[0];
    if (source == "rnr_exhaust") begin
      v.qp[0].rnr_lim = 4'd2;
      env.node[0].fw.create_qp(v.qp[0]);
    end
    for (int s = 0; s < 2; s++) begin
      for (int i = 0; i < 7; i++) env.node[s].fw.ctr_select(i, 16 * `OMR_EVU_CQ_ERR + i);
      env.node[s].fw.ctr_select(7, 16 * `OMR_EVU_CQ + 7);
      env.node[s].fw.ctr_select(8, 16 * `OMR_EVU_CQ + 8);
      env.node[s].fw.ctr_select(9, 16 * `OMR_EVU_CQ + 9);
      env.node[s].fw.ctr_snapshot();
    end
    cqe_ch = sb.cqe_pub.subscribe("err_source.cqe");
    fork
      collect();
    join_none
    env.wd.set_note("enabling");
    env.enable();
    fork
      background();
      victim(v);
    join
    drain_traffic({"error source ", source});
    if (broken) check_cqes(0, v, 1, `OMR_ERR_NONE, 0);
    else check_cqes(0, v, 2, syn_a, n_behind);
    check_event_of(0, v.qp[0].qid, broken ? `OMR_AEV_QP_BROKEN : `OMR_AEV_QP_ERROR, syn_a);
    if (b_fails) check_event_of(1, v.qp[1].qid, `OMR_AEV_QP_ERROR, syn_b);
    check_source_counters();
    void'(check(bad_order == 0, $sformatf("CQEs out of WQE order on a shared CQ: %0d", bad_order)));
    keep = conns;
    if (broken) conns.delete(0);
    check_states();
    conns = keep;
    finish_e2e();
  endtask
endclass
