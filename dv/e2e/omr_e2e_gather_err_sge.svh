// omr_e2e_gather_err_sge: an AXI error in mid-gather of a multi-SGE WQE while other QPs' CQEs
// are bound for the same CQ (a corner case of the requirements). All SQ completions on A go to
// CQ 0, and +qps=N connections (default 12) share it. On connection 0: two good Writes
// (completed), then a message (+op=write or send) of five MTUs gathered from three SGEs in
// three source regions of its own, the middle SGE crossing packets 1 to 3; the memory model
// answers reads of 64 bytes inside the middle SGE, in packet 2, with +resp=slverr or decerr
// (default slverr); then three more Writes. Connections 1 .. qps-1 send Writes and Sends
// throughout. The reference model predicts the failing QP's error CQE (OMR_ERR_AXI_GATHER) and
// flush CQEs, its QP error event, the other QPs' CQEs in order per QP with their data, and
// what was placed at B; the scoreboard checks all of them.
class omr_e2e_gather_err_sge extends omr_e2e_fault_base;
  string op;
  bit [1:0] resp;

  function new(string name, omr_env env);
    super.new(name, env);
    op = plusarg_str("op", "write");
    if (op != "write" && op != "send") error({"+op: unknown ", op});
    resp = (plusarg_str("resp", "slverr") == "decerr") ? `OMR_AXI_RESP_DECERR :
        `OMR_AXI_RESP_SLVERR;
  endfunction

  protected task bad_msg(omr_e2e_conn c);
    omr_fw_agent            fa = env.node[0].fw;
    omr_mr                  mr                  [3];
    omr_mr                  dmr;
    omr_wqe                 w;
    omr_ref_msg             m;
    int unsigned            mtu = c.qp[0].mtu();
    int unsigned            n = 5 * mtu;
    int unsigned            len                 [3];
    byte unsigned           b                   [$];
    longint unsigned        lo;
    bit              [63:0] sva                 [3];
    int unsigned            err_off;
    len[0] = mtu / 2 + 7;
    len[1] = 3 * mtu;
    len[2] = n - len[0] - len[1];
    for (int i = 0; i < 3; i++) begin
      bit [63:0] va = 64'h0000_7800_0000_0000 + (64'(i) << 28) + 64'(rng.range(0, 4095));
      mr[i] = fa.register_region(va, 64'(len[i] + 4096), pd, 8'(1 << `OMR_KR_LOCAL_READ));
      fill_random(0, mr[i], mr[i].va, len[i] + 4096, b);
      sva[i] = mr[i].va + 64'(rng.range(0, 2048));
    end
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
    for (int i = 0; i < 3; i++) w.add_sge(sva[i], len[i], mr[i].key());
    // 64 bytes of the middle SGE inside packet 2 (message bytes 2 MTU + MTU / 4 on).
    err_off = 2 * mtu + mtu / 4 - len[0];
    lo      = mr[1].va2pa(sva[1] + 64'(err_off));
    void'(env.node[0].mem.add_err_range(lo, lo + 64, resp, 1'b1, 1'b0));
    model.add_gather_err(0, lo, lo + 64);
    post(c, 0, w, 1'b0, m);
    info($sformatf(
         "message with a gather error in its middle SGE (packet 2): %s", m.convert2string()));
    flushed_msgs(c, 3);
    ring(c, 0);
  endtask

  virtual task body();
    info($sformatf(
         "gather error in a multi-SGE %s beside %0d other connections on one CQ", op, n_qps - 1));
    setup_all();
    fork
      background();
      begin
        good_msgs(conns[0], 2, "connection 0: good Writes before the gather error");
        bad_msg(conns[0]);
      end
    join
    drain_traffic("gather error in a multi-SGE WQE");
    finish_e2e();
  endtask
endclass
