// omr_e2e_base: base of the end-to-end tests checked by the reference model. On top of
// omr_test_base it owns the reference model (omr_ref_model), the end-to-end scoreboard
// (omr_ref_scoreboard, an environment extension) and the coverage collector, and has the
// helpers the tests share:
//   setup_eq       an async event ring on each instance (64 entries);
//   make_cq        a CQ, polled by the scoreboard or left unpolled;
//   make_regions   source regions (local read, filled with random bytes) and destination
//                  regions (remote and local write), contiguous or paged;
//   connect        connections, each a QP on A and one on B, told to the model;
//   write_wqe, send_wqe   a WQE with its SGEs over the source regions and, for a Write, its
//                  destination area, filled with a guard pattern and tracked by the model;
//   post_recv_for  a receive WQE of at least a given capacity, its buffers tracked;
//   post           flow control (SQ ring space and outstanding messages, from the completions
//                  the scoreboard has matched), then the WQE to the firmware agent and the model;
//   ring           the SQ doorbell, stamping the messages it covers;
//   drain_traffic  waits until every expected CQE came (else diagnosis), then a quiet period;
//   finish_e2e     the scoreboard's end-of-traffic checks.
// Knob plusargs: +bp=1 (random AXI ready, read bandwidth and reordering, write response
// reordering, memory latency 20 to 200 cycles, MAC tready on 80% of cycles), +sr=1 (the
// connections' QPs created with SR_MODE set: selective repeat), +rd_lat=N,
// +wr_lat=N, +tx_ready_pct=N, +pace=1 (both MACs paced at the configuration's port rate,
// TX and RX), +dup_pm=N, +reorder_pm=N (link), +ack_every=N (the QPs'
// ACK_EVERY: an ack request every N packets besides each message's last), +stall_cycles=N
// (traffic has stalled when CQEs are outstanding and neither a CQE nor a doorbell came for N
// core_clk cycles, default 50,000: every wait then gives up and the test diagnoses and fails),
// +drain_cycles=N (the longest wait for the CQEs after the last post, default 2,000,000),
// +max_cycles=N (watchdog).
virtual class omr_e2e_base extends omr_test_base;
  localparam int unsigned GUARD = 32;
  localparam longint unsigned GUARD64 = 64'(GUARD);
  localparam byte unsigned GUARD_BYTE = 8'hA5;

  omr_ref_model             model;
  omr_ref_scoreboard        sb;
  omr_cov_collector         cov;
  omr_e2e_eq                eq             [2];
  omr_mr                    src            [2] [$];
  omr_mr                    dst            [2] [$];
  longint unsigned          dst_used       [2] [$];
  omr_e2e_conn              conns          [$];
  bit                [15:0] pd                      = 16'h0042;
  int unsigned              drain_cycles;
  int unsigned              stall_cycles;
  bit                       stall_seen;
  int unsigned              settle_cycles           = 3000;
  int unsigned              max_outstanding         = 8;
  int unsigned              push_pct                = 20;
  int unsigned              unsignaled_pct          = 0;
  int unsigned              solicited_pct           = 30;
  bit                       bp;
  int unsigned              ack_every;
  bit                       sr;
  longint unsigned          next_wrid               = 1;
  // SQ and RQ ring size (log2 of 64-byte blocks) of the QPs connect() creates.
  int unsigned              ring_log                = 8;
  // A's QPN of the first connection connect() creates (the next ones follow it).
  int unsigned              qpn_first               = 3;

  function new(string name, omr_env env);
    super.new(name, env);
    model = new("model", this, env);
    sb    = new("sb", this, env, model);
    cov   = new("cov", this, env, model, sb);
    env.add_extension(sb);
    env.add_extension(cov);
    env.wd.add_reporter(sb);
    drain_cycles = plusarg_int("drain_cycles", 2_000_000);
    stall_cycles = plusarg_int("stall_cycles", 50_000);
    bp           = plusarg_int("bp", 0) != 0;
    ack_every    = plusarg_int("ack_every", 0);
    sr           = plusarg_int("sr", 0) != 0;
    env.wd.limit = longint'(plusarg_int("max_cycles", 3_000_000));
  endfunction

  virtual function void configure();
    for (int i = 0; i < 2; i++) begin
      omr_axi_mem m = env.node[i].mem;
      env.node[i].fw.key_count     = 256;
      m.rd_lat                     = plusarg_int("rd_lat", 20);
      m.wr_lat                     = plusarg_int("wr_lat", 10);
      env.node[i].mac.tx_ready_pct = plusarg_int("tx_ready_pct", bp ? 80 : 100);
      if (bp) begin
        m.rd_lat        = rng.range(20, 200);
        m.wr_lat        = rng.range(10, 200);
        m.rd_beat_pct   = 70;
        m.w_ready_pct   = 70;
        m.aw_ready_pct  = 70;
        m.ar_ready_pct  = 70;
        m.rd_reorder    = 1'b1;
        m.rd_interleave = 1'b1;
        m.wr_reorder    = 1'b1;
        info($sformatf(
             "%s memory: read latency %0d, write latency %0d, 70%% ready and bandwidth",
             env.node[i].label,
             m.rd_lat,
             m.wr_lat
             ));
      end
    end
    if (plusarg_int("pace", 0) != 0) begin
      for (int i = 0; i < 2; i++) begin
        env.node[i].mac.tx_pace_gbps = omr_tb_cfg_pkg::LINK_GBPS;
        env.node[i].mac.rx_pace_gbps = omr_tb_cfg_pkg::LINK_GBPS;
      end
    end
    // +dup_pm and +reorder_pm, else the environment's +link_dup_pm and +link_reorder_pm.
    env.link.dup_pm     = plusarg_int("dup_pm", env.link.dup_pm);
    env.link.reorder_pm = plusarg_int("reorder_pm", env.link.reorder_pm);
  endfunction

  // s when c is set, else "" (for messages).
  static function string opt(bit c, string s);
    return c ? s : "";
  endfunction

  // ---------------------------------------------------------------------------------------
  // Set-up
  // ---------------------------------------------------------------------------------------
  task setup_eq();
    for (int i = 0; i < 2; i++) begin
      eq[i] = new();
      eq[i].setup(env.node[i].fw, 6, 7);
      sb.set_eq(i, eq[i].base, eq[i].log_n);
    end
  endtask

  task make_cq(int node, int unsigned cqn, int unsigned log_n, bit poll, output omr_cq cq);
    env.wd.set_note($sformatf("creating CQ %0d on %s", cqn, env.node[node].label));
    env.node[node].fw.create_cq(cqn, log_n, 0, cq);
    if (poll) sb.start_poll(node, cq);
    else model.set_unpolled(node, cqn);
  endtask

  // Regions of node `node`: n_src sources of src_bytes (local read, random contents) and n_dst
  // destinations of dst_bytes (remote write and local write); every paged_pct percent paged.
  task make_regions(int node, int unsigned n_src, int unsigned src_bytes, int unsigned n_dst,
                    int unsigned dst_bytes, int unsigned paged_pct = 0);
    omr_fw_agent         fw = env.node[node].fw;
    omr_mr               mr;
    byte unsigned        b                      [$];
    bit           [63:0] va;
    for (int unsigned r = 0; r < n_src; r++) begin
      va = 64'h0000_7F00_0000_0000 + (64'(node) << 36) + (64'(r) << 28) + 64'(rng.range(0, 4095));
      mr = fw.register_region(va, 64'(src_bytes), pd, 8'(1 << `OMR_KR_LOCAL_READ),
                              rng.chance(paged_pct));
      fill_random(node, mr, mr.va, src_bytes, b);
      src[node].push_back(mr);
    end
    for (int unsigned r = 0; r < n_dst; r++) begin
      va = 64'h0000_5500_0000_0000 + (64'(node) << 36) + (64'(r) << 28) + 64'(rng.range(0, 4095));
      mr = fw.register_region(
          va,
          64'(dst_bytes),
          pd,
          8'((1 << `OMR_KR_REMOTE_WRITE) | (1 << `OMR_KR_LOCAL_WRITE)),
          rng.chance(
              paged_pct)
      );
      dst[node].push_back(mr);
      dst_used[node].push_back(0);
    end
  endtask

  // n connections. mtu_code -1 picks each connection's MTU at random up to the
  // configuration's largest, -2 cycles through them in connection order. psn_wrap starts
  // each requester's PSNs a few packets below 2^24. sq_cqn and
  // rq_cqn are the CQs on both sides. A's QP numbers start at qpn_first; B's differ from A's.
  task connect(int unsigned n, int mtu_code, bit psn_wrap, int unsigned sq_cqn, int unsigned rq_cqn,
               bit vlan = 1'b0);
    omr_e2e_conn c;
    int unsigned max_code = $clog2(omr_tb_cfg_pkg::MAX_MTU / 256);
    int unsigned qa;
    int unsigned qb;
    for (int unsigned i = 0; i < n; i++) begin
      c       = new();
      c.index = conns.size();
      qa      = (qpn_first + c.index) % omr_tb_cfg_pkg::NUM_QP;
      qb      = (qa + omr_tb_cfg_pkg::NUM_QP / 2 + 1) % omr_tb_cfg_pkg::NUM_QP;
      for (int s = 0; s < 2; s++) begin
        c.qp[s] = new();
        c.qp[s].qid = (s == 0) ? qa : qb;
        c.qp[s].mtu_code = 3'((mtu_code == -1) ? rng.range(0, max_code) : (mtu_code == -2) ?
                              c.index % (max_code + 1) : mtu_code);
        c.qp[s].pd = pd;
        c.qp[s].sq_cqn = 16'(sq_cqn);
        c.qp[s].rq_cqn = 16'(rq_cqn);
        c.qp[s].udp_sport = 16'hC000 + 16'(c.qp[s].qid);
        c.qp[s].tos = rng.next_byte() & 8'hFC;
        c.qp[s].vlan_en = vlan;
        c.qp[s].ack_every = 8'(ack_every);
        c.qp[s].sr_mode = sr;
        c.qp[s].vlan_vid = 12'(rng.range(1, 4094));
        c.qp[s].vlan_pcp = 3'(rng.range(0, 7));
        c.qp[s].sq_log = 5'(ring_log);
        c.qp[s].rq_log = 5'(ring_log);
        c.qp[s].npsn0 = psn_wrap ? 24'(24'hFF_FFFF - 24'(rng.range(0, 6))) :
            24'(rng.range(0, 24'hFF_F000));
      end
      c.qp[1].mtu_code = c.qp[0].mtu_code;
      for (int s = 0; s < 2; s++) begin
        c.qp[s].rqpn  = 24'(c.qp[1-s].qid);
        c.qp[s].rmac  = env.node[1-s].fw.mac;
        c.qp[s].rip   = env.node[1-s].fw.ip;
        c.qp[s].epsn0 = c.qp[1-s].npsn0;
      end
      shape_qps(c);
      env.wd.set_note($sformatf("creating %s", c.name()));
      env.node[0].fw.create_qp(c.qp[0]);
      env.node[1].fw.create_qp(c.qp[1]);
      model.add_conn(0, c.qp[0], c.qp[1]);
      conns.push_back(c);
    end
  endtask

  // A test's changes to a connection's two QPs before connect() creates them (none here).
  virtual function void shape_qps(omr_e2e_conn c);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Buffers and WQEs
  // ---------------------------------------------------------------------------------------
  // An area of n bytes in a destination region of node `node`, with GUARD bytes either side
  // filled with the guard pattern (the area too) and tracked by the model. Returns its VA.
  function bit [63:0] dst_area(int node, int unsigned n, bit unaligned, output omr_mr mr);
    byte unsigned           b                                      [$];
    int unsigned            r = rng.range(0, dst[node].size() - 1);
    longint unsigned        off;
    bit              [63:0] va;
    for (int unsigned t = 0; t < dst[node].size(); t++) begin
      off = dst_used[node][r] + GUARD64 + (unaligned ? 64'(rng.range(0, 63)) : 64'(0));
      off = unaligned ? off : (off + 63) & ~64'd63;
      if (off + 64'(n) + GUARD64 <= dst[node][r].len) break;
      r = (r + 1) % dst[node].size();
    end
    mr = dst[node][r];
    if (off + 64'(n) + GUARD64 > mr.len) begin
      error($sformatf(
            "destination regions of %s exhausted (%0d bytes asked)", env.node[node].label, n));
      off = GUARD64;
    end
    dst_used[node][r] = off + 64'(n) + GUARD64;
    va                = mr.va + off;
    repeat (n + 2 * GUARD) b.push_back(GUARD_BYTE);
    mr.write_va(env.node[node].mem, va - GUARD64, b);
    model.track_va(node, mr, va - GUARD64, n + 2 * GUARD, $sformatf(
                   "destination area at va 0x%0h (+%0d guard bytes)", va, GUARD));
    return va;
  endfunction

  // Splits n bytes into k pieces (k <= n, every piece non-empty, or k = 0 for n = 0).
  function void split(int unsigned n, int unsigned k, ref int unsigned pieces[$]);
    int unsigned left = n;
    pieces.delete();
    if (k > n) k = n;
    for (int unsigned i = 0; i < k; i++) begin
      int unsigned p = (i == k - 1) ? left : rng.range(1, left - (k - 1 - i));
      pieces.push_back(p);
      left -= p;
    end
  endfunction

  // Adds SGEs for n bytes over the source regions of node `node` in nsge pieces.
  function void add_src_sges(omr_wqe w, int node, int unsigned n, int unsigned nsge, bit unaligned);
    int unsigned     pieces[$];
    omr_mr           mr;
    longint unsigned off;
    split(n, nsge, pieces);
    foreach (pieces[i]) begin
      mr  = src[node][rng.range(0, src[node].size()-1)];
      off = (mr.len > 64'(pieces[i])) ? 64'(rng.range(0, 32'(mr.len - 64'(pieces[i])))) : 0;
      if (!unaligned) off = off & ~64'd63;
      w.add_sge(mr.va + off, pieces[i], mr.key());
    end
  endfunction

  function omr_wqe new_wqe(bit [7:0] opc);
    omr_wqe w = new();
    w.opcode = opc;
    w.flags  = rng.chance(unsignaled_pct) ? 8'h00 : 8'(1 << `OMR_WQF_SIGNALED);
    if (rng.chance(solicited_pct)) w.flags |= 8'(1 << `OMR_WQF_SOLICITED);
    w.imm  = rng.next();
    w.wrid = {16'hE2E0, 48'(next_wrid++)};
    return w;
  endfunction

  // A Write or Write with immediate of n bytes from side d of connection c, nsge SGEs, with
  // its destination area at the peer.
  function omr_wqe write_wqe(omr_e2e_conn c, int d, bit imm, int unsigned n, int unsigned nsge,
                             bit unaligned);
    omr_wqe w = new_wqe(imm ? `OMR_WOP_WRITE_IMM : `OMR_WOP_WRITE);
    omr_mr  mr;
    w.raddr = dst_area(1 - d, n, unaligned, mr);
    w.rkey  = mr.key();
    add_src_sges(w, d, n, nsge, unaligned);
    return w;
  endfunction

  function omr_wqe send_wqe(omr_e2e_conn c, int d, bit imm, int unsigned n, int unsigned nsge,
                            bit unaligned);
    omr_wqe w = new_wqe(imm ? `OMR_WOP_SEND_IMM : `OMR_WOP_SEND);
    add_src_sges(w, d, n, nsge, unaligned);
    return w;
  endfunction

  // A receive WQE on side s of connection c with room for at least n bytes in nsge SGEs
  // (plus up to 64 bytes of slack in the last), each buffer a tracked destination area;
  // posted to the firmware agent and the model (the RQ doorbell is rung by ring_rq).
  task post_recv_for(omr_e2e_conn c, int s, int unsigned n, int unsigned nsge, bit unaligned);
    omr_wqe             w = new_wqe(`OMR_WOP_RECV);
    int unsigned        pieces                     [$];
    omr_mr              mr;
    bit          [63:0] va;
    bit          [15:0] idx;
    int unsigned        slack = rng.range(0, 64);
    omr_ref_qp          rq;
    if (nsge == 0 && n + slack != 0) nsge = 1;
    split(n + slack, nsge, pieces);
    foreach (pieces[i]) begin
      va = dst_area(s, pieces[i], unaligned, mr);
      w.add_sge(va, pieces[i], mr.key());
    end
    w.flags = 8'h00;
    env.node[s].fw.post_recv(c.qp[s], w, idx);
    model.post_recv(s, c.qp[s], w, idx);
    rq = model.find_qp(s, c.qp[s].qid);
    if (rq != null && rq.rq.size() != 0) c.recvs[s].push_back(rq.rq[rq.rq.size()-1]);
  endtask

  task ring_rq(omr_e2e_conn c, int s);
    env.node[s].fw.ring_rq(c.qp[s]);
  endtask

  // ---------------------------------------------------------------------------------------
  // Posting with flow control
  // ---------------------------------------------------------------------------------------
  // Blocks of side d's SQ still held by messages whose completion has not been seen (a
  // message is done once its CQE, or a later message's, was matched).
  function int unsigned sq_held(omr_e2e_conn c, int d);
    int          last = -1;
    int unsigned n = 0;
    foreach (c.sent[d][i]) if (c.sent[d][i].t_cqe != 0) last = i;
    for (int i = 0; i <= last; i++) void'(c.sent[d].pop_front());
    foreach (c.sent[d][i]) n += c.sent[d][i].nblocks;
    return n;
  endfunction

  task post(omr_e2e_conn c, int d, omr_wqe w, bit push, output omr_ref_msg m);
    bit          [15:0] idx;
    int unsigned        ring = 1 << c.qp[d].sq_log;
    int unsigned        waited = 0;
    env.wd.set_note($sformatf("%s side %0d: SQ space", c.name(), d));
    while (!stall_seen && (sq_held(
        c, d
    ) + w.nblocks() >= ring || c.sent[d].size() >= max_outstanding)) begin
      @(posedge env.core.clk);
      waited++;
      if (sb.stalled(stall_cycles))
        stalled_now($sformatf("%s: waiting %0d cycles for SQ space", c.name(), waited));
    end
    env.node[d].fw.post_send(c.qp[d], w, push, idx);
    m = model.post_send(d, c.qp[d], w, idx);
    sb.note_progress();
    c.sent[d].push_back(m);
    c.pend_db[d].push_back(m);
    c.n_posted[d]++;
  endtask

  // Traffic stalled: reported once; every later wait gives up at once.
  function void stalled_now(string what);
    if (stall_seen) return;
    stall_seen = 1'b1;
    error($sformatf(
          "traffic stalled: %0d CQEs outstanding, none and no doorbell for %0d cycles (%s)",
          sb.outstanding(),
          stall_cycles,
          what
          ));
  endfunction

  task ring(omr_e2e_conn c, int d);
    env.node[d].fw.ring_sq(c.qp[d]);
    sb.note_progress();
    foreach (c.pend_db[d][i]) c.pend_db[d][i].t_db = env.node[d].fw.last_db_cycle;
    c.pend_db[d].delete();
  endtask

  // Waits until every side-d completion of connection c has come (for tests that need a QP
  // idle before a fault).
  task wait_conn_idle(omr_e2e_conn c, int d, string what);
    int unsigned n = 0;
    env.wd.set_note(what);
    while (!stall_seen && sb.outstanding_stream(
        d, 32'(c.qp[d].sq_cqn), c.qp[d].qid, 1'b0
    ) != 0) begin
      @(posedge env.core.clk);
      n++;
      if (sb.stalled(stall_cycles) || n > drain_cycles) stalled_now(what);
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // End of traffic
  // ---------------------------------------------------------------------------------------
  // Reads the QP context line of a queue through QP_CMD READ and prints its progress fields.
  task dump_qp(int node, int unsigned qid);
    bit [`OMR_CTX_LINE_W-1:0] l;
    env.node[node].fw.qp_read_line(qid, l);
    info($sformatf(
         {
           "  %s QP %0d context: STATE %0d ERR_SYN 0x%02h NPSN 0x%06h SQ_CI %0d UNA_PSN 0x%06h ",
           "CPL_IDX %0d EPSN 0x%06h RMSN %0d RQ_PI %0d RQ_CI %0d"
         },
         env.node[node].label,
         qid,
         l[`OMR_CX_STATE+:8],
         l[`OMR_CX_ERR_SYN+:8],
         l[`OMR_CX_NPSN+:24],
         l[`OMR_CX_SQ_CI+:16],
         l[`OMR_CX_UNA_PSN+:24],
         l[`OMR_CX_CPL_IDX+:16],
         l[`OMR_CX_EPSN+:24],
         l[`OMR_CX_RMSN+:24],
         l[`OMR_CX_RQ_PI+:16],
         l[`OMR_CX_RQ_CI+:16]
         ));
  endtask

  // The RX parser's drop and pass counters of both instances (those not zero).
  task dump_rx_counters();
    int unsigned cnt  [string];
    string       line;
    for (int i = 0; i < 2; i++) begin
      env.node[i].fw.rx_drop_counters(cnt);
      line = "";
      foreach (cnt[k]) if (cnt[k] != 0) line = {line, $sformatf(" %s %0d", k, cnt[k])};
      info({"  ", env.node[i].label, " RX parser counters:", line});
    end
  endtask

  task drain_traffic(string what);
    bit ok;
    env.wd.set_note({what, ": every expected CQE"});
    if (stall_seen) ok = 1'b0;
    else sb.wait_all(stall_cycles, drain_cycles, ok);
    if (!ok) begin
      stalled_now({what, ": waiting for the last CQEs"});
      error($sformatf("%s: %0d expected CQEs outstanding", what, sb.outstanding()));
      diagnose();
      dump_rx_counters();
      // The first connection with a completion outstanding: its contexts on both sides.
      foreach (conns[i]) begin
        if (sb.outstanding_stream(
                0, 32'(conns[i].qp[0].sq_cqn), conns[i].qp[0].qid, 1'b0
            ) != 0 || sb.outstanding_stream(
                1, 32'(conns[i].qp[1].rq_cqn), conns[i].qp[1].qid, 1'b1
            ) != 0) begin
          info({"first stopped connection: ", conns[i].name()});
          dump_qp(0, conns[i].qp[0].qid);
          dump_qp(1, conns[i].qp[1].qid);
          break;
        end
      end
    end
    env.wd.set_note({what, ": quiet period"});
    env.wait_core(settle_cycles);
  endtask

  task finish_e2e();
    sb.finish_checks();
  endtask
endclass
