// omr_e2e_gather_err: an SLVERR in mid-gather while other QPs' CQEs are bound for the same CQ
// (a corner case of the requirements). All connections' SQ completions on A go to CQ 0. On
// connection 0: two good Writes (completed), then a message (+op=write or send) of 4 MTUs from
// a source region of its own, whose third packet's gather meets an SLVERR range (32 bytes in
// the middle of that packet's payload, reads only); then two more Writes. Connections
// 1 .. qps-1 keep sending throughout (background traffic), so their CQEs share CQ 0 with the
// failing QP's. The reference model predicts: packets 0 and 1 placed at B (a Send's receive
// WQE stays unconsumed: no CQE at B), the packet with the error never sent, A's QP in ERROR
// with OMR_ERR_AXI_GATHER (a QP error event), the message completing with that status and
// the two behind it with OMR_ERR_FLUSH, and every other QP's completions, in order per QP.
class omr_e2e_gather_err extends omr_e2e_fault_base;
  string op;

  function new(string name, omr_env env);
    super.new(name, env);
    op = plusarg_str("op", "write");
    if (op != "write" && op != "send") error({"+op: unknown ", op});
  endfunction

  protected task bad_msg(omr_e2e_conn c);
    omr_fw_agent            fa = env.node[0].fw;
    omr_mr                  mr;
    omr_mr                  dmr;
    omr_wqe                 w;
    omr_ref_msg             m;
    int unsigned            mtu = c.qp[0].mtu();
    int unsigned            n = 4 * mtu;
    bit              [63:0] va = 64'h0000_7700_0000_0000 + 64'(rng.range(0, 4095));
    byte unsigned           b                                                      [$];
    longint unsigned        lo;
    int unsigned            mid;
    mr = fa.register_region(va, 64'(n + 4096), pd, 8'(1 << `OMR_KR_LOCAL_READ));
    fill_random(0, mr, mr.va, n + 4096, b);
    if (op == "send") begin
      post_recv_for(c, 1, n, 3, 1'b1);
      ring_rq(c, 1);
      w = new_wqe(`OMR_WOP_SEND);
    end else begin
      w       = new_wqe(`OMR_WOP_WRITE);
      w.raddr = dst_area(1, n, 1'b1, dmr);
      w.rkey  = dmr.key();
    end
    w.flags = 8'(1 << `OMR_WQF_SIGNALED);
    w.add_sge(mr.va + 64'h13, n, mr.key());
    // The error range: 32 bytes in the middle of packet 2's payload.
    mid = 2 * mtu + mtu / 2;
    lo  = mr.va2pa(mr.va + 64'h13 + 64'(mid));
    void'(env.node[0].mem.add_err_range(lo, lo + 32, `OMR_AXI_RESP_SLVERR, 1'b1, 1'b0));
    model.add_gather_err(0, lo, lo + 32);
    post(c, 0, w, 1'b0, m);
    info($sformatf("message with a gather error in packet 2: %s", m.convert2string()));
    flushed_msgs(c, 2);
    ring(c, 0);
  endtask

  virtual task body();
    info($sformatf("SLVERR in mid-gather (%s) beside %0d other connections on one CQ", op, n_qps - 1
         ));
    setup_all();
    fork
      background();
      begin
        good_msgs(conns[0], 2, "connection 0: good Writes before the gather error");
        bad_msg(conns[0]);
      end
    join
    drain_traffic("gather error");
    finish_e2e();
  endtask
endclass
