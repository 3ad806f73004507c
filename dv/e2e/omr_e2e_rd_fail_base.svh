// omr_e2e_rd_fail_base: the helpers of the tests of Read placement failures on several queues
// (rd_fail_many) and of a queue created again after one (rd_fail_recreate). Their QPs are not
// told to the reference model: the tests check A's completions themselves (the model does not
// predict a requester's placement failure) and the frame checker is off (sb.pkts.ignore).
//   allow_bytes   bytes a region of a node may receive, with their values (the scoreboard's
//                 write check then accepts those writes only; not compared at the end);
//   make_pair     QP qa on A and qb on B connected, with the read depths set before creation
//                 (*Responder*, Read requests, Window: the sum of the queues' depths stays
//                 within RDREQ_ENTRIES);
//   small_wqe, rd_wqe   a signaled one-packet Write or Send, a signaled Read into one SGE;
//   collect       takes every CQE of A's CQ cq_a as it arrives, with its cycle and time;
//   wait_cqes     waits until a QP has n CQEs, or a time-out (+cqe_wait, 30,000 cycles);
//   check_stream  one QP's CQEs against its posted WQEs: one CQE per WQE in WQE order and each
//                 status in its allowed set; every wrong CQE named with its cycle and time;
//   check_state   a QP's context STATE and ERR_SYN;
//   other_qp      a Write on another connection, checked by the scoreboard;
//   first_wrong   at the end, an error naming the earliest wrong CQE of the run.
virtual class omr_e2e_rd_fail_base extends omr_e2e_base;
  localparam int unsigned SMALL = 200;
  // A CQE status set: exactly one value, or that value or OMR_ERR_FLUSH.
  localparam int unsigned ST_ONE = 0;
  localparam int unsigned ST_OR_FLUSH = 1;

  omr_cq           cq_a;
  bit              collecting;
  omr_cqe          got        [$];
  longint unsigned got_cyc    [$];
  longint unsigned got_ns     [$];
  // The earliest wrong CQE found by check_stream: its arrival cycle (0: none) and description.
  longint unsigned wrong_cyc;
  string           wrong_what;
  // The longest wait for a step's CQEs (+cqe_wait, core_clk cycles).
  int unsigned     cqe_wait;

  function new(string name, omr_env env);
    super.new(name, env);
    cqe_wait = plusarg_int("cqe_wait", 30000);
  endfunction

  function void allow_bytes(int node, omr_mr mr, bit [63:0] va, const ref byte unsigned b[$]);
    longint unsigned pa;
    foreach (b[i]) begin
      pa                      = mr.va2pa(va + 64'(i));
      model.exp_mem[node][pa] = b[i];
      model.kind[node][pa]    = 2'd1;
    end
  endfunction

  task make_pair(int unsigned qa, int unsigned qb, bit [2:0] mtu_code, bit [23:0] psn_a,
                 bit [23:0] psn_b, int unsigned depth, output omr_qp a, output omr_qp b);
    omr_qp q[2];
    for (int s = 0; s < 2; s++) begin
      q[s]               = new();
      q[s].qid           = (s == 0) ? qa : qb;
      q[s].mtu_code      = mtu_code;
      q[s].pd            = pd;
      q[s].sq_cqn        = 16'd0;
      q[s].rq_cqn        = 16'd1;
      q[s].udp_sport     = 16'hC000 + 16'(q[s].qid);
      q[s].rd_resp_depth = 4'((depth >= 16) ? 0 : depth);
      q[s].rd_req_depth  = 4'((depth >= 16) ? 0 : depth);
      q[s].rq_max_sge    = 2;
      q[s].npsn0         = (s == 0) ? psn_a : psn_b;
      q[s].epsn0         = (s == 0) ? psn_b : psn_a;
    end
    for (int s = 0; s < 2; s++) begin
      q[s].rqpn = 24'(q[1-s].qid);
      q[s].rmac = env.node[1-s].fw.mac;
      q[s].rip  = env.node[1-s].fw.ip;
    end
    env.wd.set_note($sformatf("creating QP %0d on A and QP %0d on B", qa, qb));
    env.node[0].fw.create_qp(q[0]);
    env.node[1].fw.create_qp(q[1]);
    a = q[0];
    b = q[1];
  endtask

  // A signaled one-packet Write (to raddr of region dmr) or Send of SMALL bytes from va of smr.
  function omr_wqe small_wqe(bit send, omr_mr smr, bit [63:0] va, omr_mr dmr, bit [63:0] raddr,
                             bit [63:0] wrid);
    omr_wqe w = new();
    w.opcode = send ? `OMR_WOP_SEND : `OMR_WOP_WRITE;
    w.flags  = 8'(1 << `OMR_WQF_SIGNALED);
    w.wrid   = wrid;
    if (!send) begin
      w.raddr = raddr;
      w.rkey  = dmr.key();
    end
    w.add_sge(va, SMALL, smr.key());
    return w;
  endfunction

  // A signaled Read of n bytes from raddr of the peer's region rmr into va of the local lmr.
  function omr_wqe rd_wqe(omr_mr rmr, bit [63:0] raddr, omr_mr lmr, bit [63:0] va, int unsigned n,
                          bit [63:0] wrid);
    omr_wqe w = new();
    w.opcode = `OMR_WOP_READ;
    w.flags  = 8'(1 << `OMR_WQF_SIGNALED);
    w.raddr  = raddr;
    w.rkey   = rmr.key();
    w.wrid   = wrid;
    w.add_sge(va, n, lmr.key());
    return w;
  endfunction

  // Runs until collecting is cleared: every CQE of cq_a, consumed as it arrives.
  task collect();
    omr_cqe e;
    collecting = 1'b1;
    while (collecting) begin
      if (env.node[0].fw.cq_peek(cq_a, e)) begin
        env.node[0].fw.poll_cq(cq_a, e, 10);
        got.push_back(e);
        got_cyc.push_back(env.core.cycle);
        got_ns.push_back(longint'($time));
        info($sformatf("A at cycle %0d: %s", env.core.cycle, e.convert2string()));
        continue;
      end
      env.wait_core(4);
    end
  endtask

  function int unsigned n_got(int unsigned qpn);
    int unsigned n = 0;
    foreach (got[i]) if (got[i].qpn == 24'(qpn)) n++;
    return n;
  endfunction

  // Waits until QP qpn has at least n CQEs on cq_a, at most `limit` cycles; 1 if they came.
  task wait_cqes(int unsigned qpn, int unsigned n, int unsigned limit, string what, output bit ok);
    int unsigned waited = 0;
    env.wd.set_note(what);
    while (n_got(
        qpn
    ) < n && waited < limit) begin
      env.wait_core(8);
      waited += 8;
    end
    ok = n_got(qpn) >= n;
    if (!ok)
      error($sformatf(
            "%s: QP %0d has %0d of %0d CQEs after %0d cycles", what, qpn, n_got(qpn), n, limit));
  endtask

  protected function void note_wrong(longint unsigned cyc, string what);
    error(what);
    if (wrong_cyc == 0 || cyc < wrong_cyc) begin
      wrong_cyc  = cyc;
      wrong_what = what;
    end
  endfunction

  static function bit [7:0] cqe_opc(omr_wqe w);
    return (w.opcode == `OMR_WOP_READ) ? `OMR_CQE_OPC_READ :
        (w.opcode == `OMR_WOP_SEND) ? `OMR_CQE_OPC_SEND : `OMR_CQE_OPC_WRITE;
  endfunction

  // The CQEs of QP qpn from its CQE number `from` on (its earlier ones are checked elsewhere)
  // against its WQEs wq (SQ indices idx): one CQE per WQE, in WQE order, with opcode, wrid and
  // SQ index; the status of WQE k in st_set[k] (ST_ONE: st[k]; ST_OR_FLUSH: st[k] or
  // OMR_ERR_FLUSH); no success after an error CQE of the queue (Errors, DRAM structures).
  // Returns 1 if every CQE is right.
  function bit check_stream(int unsigned qpn, int unsigned from, const ref omr_wqe wq[$],
                            const ref bit [15:0] idx[$], const ref bit [7:0] st[$],
                            const ref int unsigned st_set[$], input string who);
    int unsigned     k = 0;
    int unsigned     seen = 0;
    bit              failed = 1'b0;
    bit              ok = 1'b1;
    string           t;
    string           exp;
    string           why;
    longint unsigned last_cyc = 0;
    foreach (got[i]) begin
      if (got[i].qpn != 24'(qpn)) continue;
      seen++;
      if (seen <= from) continue;
      last_cyc = got_cyc[i];
      t = $sformatf(
          "%s QP %0d CQE %0d at cycle %0d (%0d ns): opc %0d status 0x%02h SQ index %0d",
          who,
          qpn,
          k,
          got_cyc[i],
          got_ns[i],
          got[i].opcode,
          got[i].status,
          got[i].wqe_idx
      );
      if (k >= wq.size()) begin
        note_wrong(got_cyc[i], {t, ": a CQE with no WQE left (one CQE per WQE)"});
        ok = 1'b0;
        k++;
        continue;
      end
      if (got[i].wqe_idx != idx[k] || got[i].wrid != wq[k].wrid || got[i].opcode != cqe_opc(
              wq[k]
          )) begin
        note_wrong(got_cyc[i], $sformatf(
                   "%s: expected WQE %0d (SQ index %0d, wrid 0x%0h, opc %0d): out of WQE order",
                   t,
                   k,
                   idx[k],
                   wq[k].wrid,
                   cqe_opc(
                       wq[k]
                   )
                   ));
        ok = 1'b0;
      end
      why = "";
      if (failed && got[i].status == `OMR_ERR_NONE)
        why = " (a success after the queue's error CQE)";
      exp = (st_set[k] == ST_ONE) ? $sformatf("0x%02h", st[k]) :
          $sformatf("0x%02h or OMR_ERR_FLUSH", st[k]);
      if (!(got[i].status == st[k] ||
            (st_set[k] == ST_OR_FLUSH && got[i].status == `OMR_ERR_FLUSH))) begin
        note_wrong(got_cyc[i], $sformatf("%s: status expected %s%s", t, exp, why));
        ok = 1'b0;
      end else begin
        void'(check(1'b1, {t, ": as expected"}));
      end
      if (got[i].status != `OMR_ERR_NONE) failed = 1'b1;
      k++;
    end
    for (int unsigned j = k; j < wq.size(); j++) begin
      note_wrong(64'hFFFF_FFFF_FFFF_FFFF, $sformatf(
                 "%s QP %0d: no CQE for WQE %0d (SQ index %0d, wrid 0x%0h)",
                 who,
                 qpn,
                 j,
                 idx[j],
                 wq[j].wrid
                 ));
      ok = 1'b0;
    end
    return ok;
  endfunction

  // QP qid's STATE on `node`: READY (want_err 0), or ERROR or FLUSHED with ERR_SYN syn.
  task check_state(int node, int unsigned qid, bit want_err, bit [7:0] syn);
    bit [`OMR_CTX_LINE_W-1:0] l;
    bit [                7:0] st;
    env.node[node].fw.qp_read_line(qid, l);
    st = l[`OMR_CX_STATE+:8];
    if (want_err)
      void'(check(
          (st == `OMR_QPS_ERROR || st == `OMR_QPS_FLUSHED) && l[`OMR_CX_ERR_SYN+:8] == syn,
          $sformatf(
              "%s QP %0d: STATE %0d ERR_SYN 0x%02h, expected ERROR or FLUSHED with 0x%02h",
              env.node[node].label,
              qid,
              st,
              l[`OMR_CX_ERR_SYN+:8],
              syn)
      ));
    else
      void'(check(
          st == `OMR_QPS_READY,
          $sformatf(
              "%s QP %0d: STATE %0d ERR_SYN 0x%02h, expected READY",
              env.node[node].label,
              qid,
              st,
              l[`OMR_CX_ERR_SYN+:8])
      ));
  endtask

  // Other QPs keep running (Requirements, Errors): a Write on a connection of its own (A's
  // CQs 2 and 3), checked by the scoreboard against the model (CQE, B's memory, every frame
  // from now on).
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

  function void first_wrong();
    if (wrong_cyc != 0) error({"first wrong CQE: ", wrong_what});
    else void'(check(1'b1, "every CQE of A's CQ as expected"));
  endfunction
endclass
