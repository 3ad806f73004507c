// omr_e2e_traffic: random reliable-connection traffic between A and B, every result checked
// by the scoreboard against the reference model (CQEs on both sides, both memories, every
// frame sent, every write burst). Each connection's sender posts its messages from its own
// thread with flow control, ringing the SQ doorbell after one to three WQEs, or before a post
// that has to wait for earlier messages (a share of WQEs also pushed through the push window); every receive WQE a Send or Write with immediate needs
// is posted, and its RQ doorbell rung, before the sends start.
// Plusargs (defaults in brackets): +qps=N [8] connections; +msgs=N [6] messages per connection
// and direction; +ops=LIST [w,wi,s,si] opcodes among w (Write), wi (Write with immediate),
// s (Send), si (Send with immediate), r (Read: from a readable region of the peer into 1 to
// +max_sge local SGEs); +mtu_code=C [-1: random per connection; -2: every MTU
// in turn]; +min_len=N [1],
// +max_len=N [9000] message bytes (a share at 0, 1, MTU multiples and the extremes);
// +max_sge=N [4] SGEs per WQE (1 to 16); +unaligned=1 addresses and lengths off 64-byte
// boundaries; +psn_wrap=1 first PSNs just below 2^24; +bidir=1 traffic both ways;
// +paged_pct=N [0] paged regions; +vlan=1 tagged frames; +unsignaled_pct=N [0];
// +outstanding=N [8] messages in flight per sender; +fence_pct=N [0] WQEs with the fence
// flag (ordering only: no message writes a Read's source); +read_qps=N [qps, at most the
// read table's entries] connections that post Reads (the others draw another opcode); their
// QPs' RD_RESP_DEPTH share the read table, and the messages in flight per sender are at most
// that depth; plus the knobs of omr_e2e_base. With +sr=1 a monitor per instance
// (omr_e2e_sr_cqe_mon) checks each receive CQE of a selective-repeat queue against the
// arrival of its message's packets (MSN order, every packet up to its last PSN arrived).
class omr_e2e_traffic extends omr_e2e_read_base;
  int unsigned n_qps;
  int unsigned n_msgs;
  bit          op_ok     [5];
  int unsigned fence_pct;
  int unsigned read_qps;
  int          mtu_code;
  int unsigned min_len;
  int unsigned max_len;
  int unsigned max_sge;
  bit          unaligned;
  bit          psn_wrap;
  bit          bidir;
  int unsigned paged_pct;
  bit          vlan;
  omr_e2e_sr_cqe_mon cqe_mon[2];
  // Plan: per connection and direction, the opcode, length and SGE count of each message.
  int unsigned plan_opc  [$];
  int unsigned plan_len  [$];
  int unsigned plan_sge  [$];
  int unsigned plan_conn [$];
  int unsigned plan_dir  [$];

  function new(string name, omr_env env);
    string ops;
    super.new(name, env);
    n_qps           = plusarg_int("qps", 8);
    n_msgs          = plusarg_int("msgs", 6);
    mtu_code        = plusarg_int("mtu_code", -1);
    min_len         = plusarg_int("min_len", 1);
    max_len         = plusarg_int("max_len", 9000);
    max_sge         = plusarg_int("max_sge", 4);
    unaligned       = plusarg_int("unaligned", 0) != 0;
    psn_wrap        = plusarg_int("psn_wrap", 0) != 0;
    bidir           = plusarg_int("bidir", 0) != 0;
    paged_pct       = plusarg_int("paged_pct", 0);
    vlan            = plusarg_int("vlan", 0) != 0;
    unsignaled_pct  = plusarg_int("unsignaled_pct", 0);
    max_outstanding = plusarg_int("outstanding", 8);
    fence_pct       = plusarg_int("fence_pct", 0);
    read_qps        = plusarg_int("read_qps", 0);
    ops             = plusarg_str("ops", "w,wi,s,si");
    parse_ops(ops);
    if (max_sge < 1) max_sge = 1;
    if (max_sge > 16) max_sge = 16;
    if (n_qps > omr_tb_cfg_pkg::NUM_QP) n_qps = omr_tb_cfg_pkg::NUM_QP;
    if (read_qps == 0 || read_qps > n_qps) read_qps = n_qps;
    if (read_qps > omr_tb_cfg_pkg::RDREQ_ENTRIES) read_qps = omr_tb_cfg_pkg::RDREQ_ENTRIES;
    // Selective-repeat queues: receive CQEs checked against arrival on both sides.
    if (sr) begin
      for (int i = 0; i < 2; i++) begin
        cqe_mon[i] = new($sformatf("sr_cqe_mon%0d", i), this, env, model, i, 1);
        cqe_mon[i].expect_some = (op_ok[1] || op_ok[2] || op_ok[3]) && (i == 1 || bidir);
        env.add_extension(cqe_mon[i]);
      end
    end
  endfunction

  protected function void parse_ops(string ops);
    string w = "";
    for (int i = 0; i <= ops.len(); i++) begin
      if (i == ops.len() || ops[i] == ",") begin
        case (w)
          "w": op_ok[0] = 1'b1;
          "wi": op_ok[1] = 1'b1;
          "s": op_ok[2] = 1'b1;
          "si": op_ok[3] = 1'b1;
          "r": op_ok[4] = 1'b1;
          default: error({"+ops: unknown opcode ", w});
        endcase
        w = "";
      end else begin
        w = {w, ops.substr(i, i)};
      end
    end
  endfunction

  protected function int unsigned pick_len(int unsigned mtu);
    int unsigned r = rng.range(0, 99);
    int unsigned n;
    if (r < 5) n = min_len;
    else if (r < 10) n = max_len;
    else if (r < 25) n = mtu * rng.range(1, 4) + rng.range(0, 2) - 1;
    else if (r < 30) n = (min_len == 0) ? 0 : 1;
    else if (r < 60) n = rng.range(1, 512);
    else n = rng.range(min_len, max_len);
    if (n < min_len) n = min_len;
    if (n > max_len) n = max_len;
    return n;
  endfunction

  protected function int unsigned pick_opc(bit reads);
    int unsigned o;
    if (!reads && !op_ok[0] && !op_ok[1] && !op_ok[2] && !op_ok[3]) begin
      error("+ops has only Reads, on a connection beyond +read_qps");
      return 0;
    end
    do o = rng.range(0, 4); while (!op_ok[o] || (o == 4 && !reads));
    return o;
  endfunction

  protected function void make_plan();
    int unsigned len;
    int unsigned nsge;
    for (int unsigned c = 0; c < conns.size(); c++) begin
      for (int d = 0; d < (bidir ? 2 : 1); d++) begin
        for (int unsigned k = 0; k < n_msgs; k++) begin
          len  = pick_len(conns[c].qp[d].mtu());
          nsge = (len == 0) ? 0 : rng.range(1, (len < max_sge) ? len : max_sge);
          plan_opc.push_back(pick_opc(c < read_qps));
          plan_len.push_back(len);
          plan_sge.push_back(nsge);
          plan_conn.push_back(c);
          plan_dir.push_back(d);
        end
      end
    end
  endfunction

  // Bytes the plan needs in the destination regions of a node, with guards and alignment: the
  // peer's messages into it and its own Reads' local buffers.
  protected function longint unsigned dst_bytes(int node);
    longint unsigned n = 0;
    foreach (plan_len[i])
    if ((plan_opc[i] == 4) ? (plan_dir[i] == node) : (plan_dir[i] != node))
      n += 64'(plan_len[i]) + 64 + 64 + 16 * (2 * GUARD + 128);
    return n;
  endfunction

  // Whether the plan has a Read from node `node`'s side d peer: node's readable regions.
  protected function bit plan_reads_from(int node);
    foreach (plan_opc[i]) if (plan_opc[i] == 4 && plan_dir[i] != node) return 1'b1;
    return 1'b0;
  endfunction

  // Whether post() of w on side d of connection c would wait now (its flow-control test).
  protected function bit post_waits(omr_e2e_conn c, int d, omr_wqe w);
    return sq_held(c, d) + w.nblocks() >= (1 << c.qp[d].sq_log) ||
        c.sent[d].size() >= max_outstanding;
  endfunction

  protected task sender(omr_e2e_conn c, int d);
    omr_wqe      w;
    omr_ref_msg  m;
    int unsigned since_db = 0;
    int unsigned batch = rng.range(1, 3);
    int unsigned mine                    [$];
    foreach (plan_conn[i]) if (plan_conn[i] == c.index && plan_dir[i] == d) mine.push_back(i);
    foreach (mine[j]) begin
      int unsigned i = mine[j];
      case (plan_opc[i])
        0: w = write_wqe(c, d, 1'b0, plan_len[i], plan_sge[i], unaligned);
        1: w = write_wqe(c, d, 1'b1, plan_len[i], plan_sge[i], unaligned);
        2: w = send_wqe(c, d, 1'b0, plan_len[i], plan_sge[i], unaligned);
        3: w = send_wqe(c, d, 1'b1, plan_len[i], plan_sge[i], unaligned);
        default: w = read_wqe(c, d, plan_len[i], plan_sge[i], unaligned);
      endcase
      if (rng.chance(fence_pct)) w.flags |= 8'(1 << `OMR_WQF_FENCE);
      if (j == mine.size() - 1) w.flags |= 8'(1 << `OMR_WQF_SIGNALED);
      // post() waits while the SQ ring is full or max_outstanding messages are unfinished;
      // messages posted since the last doorbell can only finish once it is rung, so a post
      // that would wait rings it first (else a batch longer than max_outstanding deadlocks).
      if (since_db != 0 && post_waits(c, d, w)) begin
        ring(c, d);
        since_db = 0;
      end
      post(c, d, w, rng.chance(push_pct), m);
      if (++since_db >= batch || j == mine.size() - 1) begin
        ring(c, d);
        since_db = 0;
        batch    = rng.range(1, 3);
        env.wait_core(rng.range(0, 40));
      end
    end
  endtask

  virtual task body();
    omr_cq       cq;
    int unsigned src_bytes = (max_len < 65536 ? 65536 : max_len) + 4096;
    info($sformatf(
         "%0d connections, %0d messages per sender%s, lengths %0d..%0d, up to %0d SGEs%s%s%s",
         n_qps,
         n_msgs,
         opt(
             bidir, " both ways"
         ),
         min_len,
         max_len,
         max_sge,
         opt(
             unaligned, ", unaligned"
         ),
         opt(
             psn_wrap, ", PSN wrap"
         ),
         opt(
             bp, ", back-pressure"
         )
         ));
    setup_eq();
    for (int i = 0; i < 2; i++) begin
      make_cq(i, 0, 12, 1'b1, cq);
      make_cq(i, 1, 12, 1'b1, cq);
    end
    connect(n_qps, mtu_code, psn_wrap, 0, 1, vlan);
    if (op_ok[4]) begin
      int unsigned depth;
      set_read_depths(read_qps, depth);
      if (max_outstanding > depth) max_outstanding = depth;
      info($sformatf(
           "Reads on %0d connections, RD_RESP_DEPTH %0d, %0d messages in flight",
           read_qps,
           depth,
           max_outstanding
           ));
    end
    make_plan();
    for (int i = 0; i < 2; i++) begin
      make_regions(i, 3, src_bytes, 2, 32'(dst_bytes(i) + 65536), paged_pct);
      if (plan_reads_from(i)) make_read_regions(i, 2, src_bytes, paged_pct);
    end
    env.wd.set_note("enabling");
    env.enable();
    // Receive WQEs for every message that consumes one, then the RQ doorbells.
    foreach (plan_opc[i]) begin
      if (plan_opc[i] != 0 && plan_opc[i] != 4) begin
        omr_e2e_conn c = conns[plan_conn[i]];
        int          s = 1 - int'(plan_dir[i]);
        post_recv_for(c, s, (plan_opc[i] == 1) ? 0 : plan_len[i], (plan_opc[i] == 1) ? rng.range(
                      0, 1) : rng.range(1, max_sge), unaligned);
      end
    end
    foreach (conns[c]) begin
      for (int s = 0; s < 2; s++) if (conns[c].recvs[s].size() != 0) ring_rq(conns[c], s);
    end
    env.wd.set_note("traffic");
    fork
      begin
        foreach (conns[c]) begin
          for (int d = 0; d < (bidir ? 2 : 1); d++) begin
            automatic omr_e2e_conn cc = conns[c];
            automatic int          dd = d;
            fork
              sender(cc, dd);
            join_none
          end
        end
        wait fork;
      end
    join
    drain_traffic("traffic");
    finish_e2e();
  endtask
endclass
