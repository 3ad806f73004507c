// omr_e2e_ctx_1024 (+test=ctx_1024): the context cache target of the requirements
// (Architecture, Targets and their measurement: 1,024 QPs over 512 context entries, 200-cycle
// memory latency, 4 KB Write payload throughput within 10% of the same test with all contexts
// hitting, same latency, same MAC). One simulation runs two phases of 4 KB Writes (MTU 4096,
// one packet each, one SGE, WQEs in DRAM, one doorbell per connection per phase) from A to B
// with both MACs paced at the port rate and both memories at +rd_lat=N [200] and +wr_lat=N
// [200]:
//   all-hit reference: the first +hot_qps=N [64] connections, warmed by one 64-byte Write
//     each (every context line of A and B resident), then +hot_writes=N [2] 4 KB Writes each;
//   1,024 QPs: +qps=N [1024] connections (the first ones included), +writes=N [1] 4 KB
//     Writes each (at most 15: the rings have 16 blocks), all doorbells rung together, so the
//     1,024 contexts of each instance pass through its 512 entries.
// The payload throughput of a phase is taken from A's data frames between the 10th and the
// 90th percentile of their last beats: payload bytes over core_clk cycles. Context cache
// events (both instances) are counted over the same windows: the reference must have no miss
// (else it is not the all-hit case and the test fails); the 1,024-QP phase must miss, and its
// misses per frame are printed.
//   MEASURE ctx1024_all_hit_payload_bytes_per_cycle_<config>
//   MEASURE ctx1024_payload_bytes_per_cycle_<config>
//   MEASURE ctx1024_throughput_ratio_<config>   (target at least 0.90)
// A ratio below the target fails the test (the figures are printed either way).
class omr_e2e_ctx_1024 extends omr_e2e_base;
  localparam int unsigned LEN = 4096;
  localparam int unsigned EV_HIT = 0;
  localparam int unsigned EV_MISS = 1;
  // Source buffers of 4 KB shared by the connections in turn (sources are only read).
  localparam int unsigned SRC_BUFS = 16;

  // Window results of one phase.
  real                            bpc       [2];
  longint unsigned                win_cycles[2];
  longint unsigned                win_frames[2];
  longint unsigned                win_hits  [2];
  longint unsigned                win_misses[2];
  bit                             measured  [2];
  // Context cache event counts (both instances) sampled at each data frame's last beat.
  longint unsigned                hit_at    [$];
  longint unsigned                miss_at   [$];
  omr_channel #(omr_frame)        tx_mon;
  // Destination area and its key per connection.
  bit                      [63:0] rva       [$];
  bit                      [31:0] rkey      [$];

  function new(string name, omr_env env);
    super.new(name, env);
  endfunction

  virtual function void configure();
    super.configure();
    for (int i = 0; i < 2; i++) begin
      env.node[i].mem.rd_lat       = plusarg_int("rd_lat", 200);
      env.node[i].mem.wr_lat       = plusarg_int("wr_lat", 200);
      env.node[i].mac.tx_pace_gbps = omr_tb_cfg_pkg::LINK_GBPS;
      env.node[i].mac.rx_pace_gbps = omr_tb_cfg_pkg::LINK_GBPS;
    end
  endfunction

  // Samples the context cache event counts at every one of A's data frames, in frame order
  // (the frame's last beat is when the channel receives it).
  task sample_events();
    omr_frame f;
    omr_pkt   p;
    forever begin
      tx_mon.get(f);
      p = omr_wire::parse(f.data);
      if (p.is_transport && p.opcode != `OMR_OPC_ACK) begin
        hit_at.push_back(omr_cov_ctx_sink::count[EV_HIT]);
        miss_at.push_back(omr_cov_ctx_sink::count[EV_MISS]);
      end
    end
  endtask

  // A's data frames of one phase (drained from the base test's TX channel) and the window
  // figures; `first` is the index of the phase's first frame in the event samples.
  function void measure_phase(int ph, int unsigned first);
    omr_frame        all       [$];
    omr_frame        fr        [$];
    omr_pkt          p;
    int unsigned     lo;
    int unsigned     hi;
    longint unsigned bytes = 0;
    drain(tx[0], all);
    foreach (all[i]) begin
      p = omr_wire::parse(all[i].data);
      if (p.is_transport && p.opcode != `OMR_OPC_ACK) fr.push_back(all[i]);
    end
    lo = fr.size() / 10;
    hi = (fr.size() * 9) / 10;
    measured[ph] = check(
        hi > lo + 1 && fr[hi].last_cycle > fr[lo].last_cycle && first + hi < hit_at.size(),
        $sformatf(
            "phase %0d: %0d data frames from A, %0d event samples", ph, fr.size(), hit_at.size())
    );
    if (!measured[ph]) return;
    for (int unsigned i = lo + 1; i <= hi; i++) begin
      p = omr_wire::parse(fr[i].data);
      bytes += 64'(p.payload.size());
    end
    win_frames[ph] = 64'(hi) - 64'(lo);
    win_cycles[ph] = fr[hi].last_cycle - fr[lo].last_cycle;
    win_hits[ph]   = hit_at[first+hi] - hit_at[first+lo];
    win_misses[ph] = miss_at[first+hi] - miss_at[first+lo];
    bpc[ph]        = real'(bytes) / real'(win_cycles[ph]);
  endfunction

  // n connections as omr_e2e_base::connect makes them (MTU code, no PSN wrap, SQ CQ 0, RQ
  // CQ 1), with each pair's QPs created on A and B at the same time: the two instances have
  // their own AXI4-Lite ports, and creating 2 x 1,024 QPs one after the other would take most
  // of the test's time.
  task connect_both(int unsigned n, int unsigned mtu_code);
    omr_e2e_conn c;
    int unsigned qa;
    int unsigned qb;
    for (int unsigned i = 0; i < n; i++) begin
      c       = new();
      c.index = conns.size();
      qa      = (3 + c.index) % omr_tb_cfg_pkg::NUM_QP;
      qb      = (qa + omr_tb_cfg_pkg::NUM_QP / 2 + 1) % omr_tb_cfg_pkg::NUM_QP;
      for (int s = 0; s < 2; s++) begin
        c.qp[s]           = new();
        c.qp[s].qid       = (s == 0) ? qa : qb;
        c.qp[s].mtu_code  = 3'(mtu_code);
        c.qp[s].pd        = pd;
        c.qp[s].sq_cqn    = 16'd0;
        c.qp[s].rq_cqn    = 16'd1;
        c.qp[s].udp_sport = 16'hC000 + 16'(c.qp[s].qid);
        c.qp[s].tos       = rng.next_byte() & 8'hFC;
        c.qp[s].ack_every = 8'(ack_every);
        c.qp[s].sq_log    = 5'(ring_log);
        c.qp[s].rq_log    = 5'(ring_log);
        c.qp[s].npsn0     = 24'(rng.range(0, 24'hFF_F000));
      end
      for (int s = 0; s < 2; s++) begin
        c.qp[s].rqpn  = 24'(c.qp[1-s].qid);
        c.qp[s].rmac  = env.node[1-s].fw.mac;
        c.qp[s].rip   = env.node[1-s].fw.ip;
        c.qp[s].epsn0 = c.qp[1-s].npsn0;
      end
      env.wd.set_note($sformatf("creating %s", c.name()));
      fork
        env.node[0].fw.create_qp(c.qp[0]);
        env.node[1].fw.create_qp(c.qp[1]);
      join
      model.add_conn(0, c.qp[0], c.qp[1]);
      conns.push_back(c);
    end
  endtask

  // Offset of connection c's source buffer in the source region.
  static function int unsigned src_off(int unsigned c);
    int unsigned k = c % SRC_BUFS;
    return k * LEN;
  endfunction

  // n 4 KB Writes on each of the connections [0, n_conn), then one doorbell per connection.
  task run_writes(int unsigned n_conn, int unsigned per, string what);
    omr_wqe     w;
    omr_ref_msg m;
    omr_mr      dmr;
    for (int unsigned c = 0; c < n_conn; c++) begin
      // One destination area per connection, written again by its later Writes (the same
      // source, so the contents stay known).
      if (c >= rva.size()) begin
        rva.push_back(dst_area(1, LEN, 1'b0, dmr));
        rkey.push_back(dmr.key());
      end
      for (int unsigned k = 0; k < per; k++) begin
        w       = new_wqe(`OMR_WOP_WRITE);
        w.flags = (k == per - 1) ? 8'(1 << `OMR_WQF_SIGNALED) : 8'h00;
        w.raddr = rva[c];
        w.rkey  = rkey[c];
        w.add_sge(src[0][0].va + 64'(src_off(c)), LEN, src[0][0].key());
        post(conns[c], 0, w, 1'b0, m);
      end
    end
    env.wd.set_note({what, ": doorbells"});
    for (int unsigned c = 0; c < n_conn; c++) ring(conns[c], 0);
    drain_traffic(what);
  endtask

  virtual task body();
    omr_cq       cq;
    omr_wqe      w;
    omr_ref_msg  m;
    int unsigned n_qps = plusarg_int("qps", 1024);
    int unsigned per = plusarg_int("writes", 1);
    int unsigned n_hot = plusarg_int("hot_qps", 64);
    int unsigned hot_per = plusarg_int("hot_writes", 2);
    int unsigned code = $clog2(LEN / 256);
    int unsigned first_cold;
    real         ratio;
    if (n_qps > omr_tb_cfg_pkg::NUM_QP - 3) n_qps = omr_tb_cfg_pkg::NUM_QP - 3;
    if (n_hot > n_qps) n_hot = n_qps;
    info($sformatf(
         {
           "context cache target: all-hit reference on %0d connections x %0d, then %0d ",
           "connections x %0d over %0d context entries; 4 KB Writes, memory read latency %0d, ",
           "MACs paced at %0d Gb/s"
         },
         n_hot,
         hot_per,
         n_qps,
         per,
         omr_tb_cfg_pkg::CTX_ENTRIES,
         env.node[0].mem.rd_lat,
         omr_tb_cfg_pkg::LINK_GBPS
         ));
    void'(check(
        omr_tb_cfg_pkg::MAX_MTU >= LEN,
        $sformatf(
            "MTU 4096 in this configuration (largest %0d)", omr_tb_cfg_pkg::MAX_MTU)
    ));
    push_pct        = 0;
    // Rings of 16 blocks: at most 16 one-block WQEs outstanding per connection, and QP
    // creation (which clears both rings in DRAM) stays short for 1,024 connections.
    ring_log        = 4;
    max_outstanding = (per > hot_per) ? per : hot_per;
    settle_cycles   = 1000;
    // No other thread issues QP commands while the connections are created.
    for (int i = 0; i < 2; i++) env.node[i].fw.lean_create = 1'b1;
    tx_mon = env.node[0].mac.tx_pub.subscribe({name, ".events"});
    setup_eq();
    for (int i = 0; i < 2; i++) begin
      make_cq(i, 0, 12, 1'b1, cq);
      make_cq(i, 1, 12, 1'b1, cq);
    end
    connect_both(n_hot, code);
    make_regions(0, 1, SRC_BUFS * LEN + 8192, 0, 0);
    make_regions(1, 0, 0, 1, (n_qps + n_hot + 8) * (LEN + 256) + 65536);
    env.enable();
    fork
      sample_events();
    join_none
    // Warm-up: one 64-byte Write per hot connection, so that their contexts are resident at
    // both instances before the reference phase.
    foreach (conns[c]) begin
      w = write_wqe(conns[c], 0, 1'b0, 64, 1, 1'b0);
      post(conns[c], 0, w, 1'b0, m);
    end
    env.wd.set_note("warm-up doorbells");
    foreach (conns[c]) ring(conns[c], 0);
    drain_traffic("warm-up");
    begin
      omr_frame junk[$];
      drain(tx[0], junk);
    end
    // The event samples of the warm-up frames are dropped with them.
    hit_at.delete();
    miss_at.delete();
    run_writes(n_hot, hot_per, "all-hit reference");
    measure_phase(0, 0);
    first_cold = hit_at.size();
    connect_both(n_qps - n_hot, code);
    run_writes(n_qps, per, "1,024 QPs");
    measure_phase(1, first_cold);
    finish_e2e();
    if (!measured[0] || !measured[1]) return;
    for (int ph = 0; ph < 2; ph++) begin
      info($sformatf(
           {
             "%s: %0d data frames over %0d core_clk cycles, %0.3f payload bytes per cycle; ",
             "context events in the window (both instances): %0d hits, %0d misses"
           },
           (ph == 0) ? "all-hit reference" : "1,024 QPs",
           win_frames[ph],
           win_cycles[ph],
           bpc[ph],
           win_hits[ph],
           win_misses[ph]
           ));
    end
    ratio = bpc[1] / bpc[0];
    $display("MEASURE ctx1024_all_hit_payload_bytes_per_cycle_%s %0.3f bytes_per_core_cycle",
             omr_tb_cfg_pkg::CFG_NAME, bpc[0]);
    $display("MEASURE ctx1024_payload_bytes_per_cycle_%s %0.3f bytes_per_core_cycle",
             omr_tb_cfg_pkg::CFG_NAME, bpc[1]);
    $display("MEASURE ctx1024_throughput_ratio_%s %0.4f ratio", omr_tb_cfg_pkg::CFG_NAME, ratio);
    void'(check(
        win_misses[0] == 0,
        $sformatf(
            "all-hit reference: no context miss in its window; %0d misses", win_misses[0])
    ));
    void'(check(
        win_misses[1] != 0,
        $sformatf(
            "1,024 QPs: context misses in the window; %0d misses over %0d frames (%0.2f per frame)",
            win_misses[1],
            win_frames[1],
            real'(win_misses[1]) / real'(win_frames[1]))
    ));
    void'(check(
        ratio >= 0.90,
        $sformatf(
            "target: 1,024-QP payload throughput at least 0.90 of the all-hit case; measured %0.4f",
            ratio)
    ));
  endtask
endclass
