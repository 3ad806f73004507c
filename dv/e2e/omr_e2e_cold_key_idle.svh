// omr_e2e_cold_key_idle: TX idle of hot QPs during cold key walks, and a frame checker of
// payload against header (+test=cold_key_idle). Architecture, Targets and their measurement
// (a key walk of one QP, 2,000-cycle memory for that walk, while 64 other QPs send 4 KB Writes
// with key hits: those QPs' TX idle stays under 3%, as in the first target) and Ordering (key
// and translation results leave per QP in request order and across QPs as soon as they are
// ready, so a walk delays only its own QP; the TX frame builder pairs header and payload by
// frame handle).
// +hot [64] connections send +per [4] Writes of 4 KB each (MTU 4096, the configuration's
// largest at boot-25g), all from one source region whose key is cached by a warm-up Write per
// connection; both MACs paced at the port rate. A's scheduler burst is +burst [2] packets
// (firmware's scheduler queue setting), so that the cold connections are dispatched within a
// round of the hot ones and their walks fall while hot work is pending (with the default
// burst of 16 a hot connection's whole SQ goes in one dispatch and the cold ones come last). Once a tenth of the hot frames has left A,
// +cold [1] more connections each post one 4 KB Write from a region of its own, never used
// before, whose key entry A's memory model answers +walk_lat [2,000] cycles late (with
// +rand_walk=1 each cold key's latency is drawn from +walk_min [200] to +walk_max [3,000]).
//   * TX idle (omr_e2e_tx_idle_mon, the first target's definition: mac_clk cycles with tready
//     high, work pending and tvalid low over those with tready high and work pending; the work
//     is the hot connections' packets only, the architecture's "those QPs'"; a cold Write sent
//     inside the window, after a shorter walk, counts as a hot frame sent, so pending can end up
//     to +cold - 1 frames early, which favours the figure) over the
//     walk window: from the AXI4 read address handshake of the first cold key entry read (the
//     walk's memory read, seen on A's memory model) for the longest walk latency:
//     MEASURE cold_walk_tx_idle_pct_<config>; under 3% is checked at enclosure-100g (the
//     architecture's figure is stated there), printed only at boot-25g; the hot work must
//     still be pending at the window's end (checked);
//   * frame checker: every source byte the test writes for a hot or cold Write encodes the
//     connection, the message's index on it and the byte's offset in the message (a pattern
//     of the test's own, 8-byte words {A5, connection, message, word offset, 5A}); each data
//     frame A sends for such a Write must carry, at every payload byte, the pattern of the
//     connection its destination QPN names and of the message and offset its PSN names. A
//     payload paired with another packet's header shows as the other packet's tag, printed;
//   * the cold Writes did wait for their walks (doorbell to first TX at least the latency)
//     and each cold key entry was read late.
// Walking queues with long messages (the frame handles and key-unit request entries that a
// walking queue's packets hold): +cold_len [4096] bytes per cold Write (from a cold region of
// that length plus 4 KB); +cold_first=1 rings the cold doorbells before the hot ones (right
// after the warm-up, while every frame handle is free), so that the cold service reaches the
// segmenter's engine first; +win_skip [0] cycles after the first cold key read are left out
// of the idle window (it then lasts the longest walk latency less +win_skip), so that the
// first hot frames' doorbell-to-wire time, which is no wait for the walk, is not counted;
// +timeout [0: the QPs' default] sets every QP's TIMEOUT in ticks, for walks whose packets
// wait longer than the default timeout (a window record is pushed, and the retransmit timer
// armed, when a packet is emitted, before its walk).
// The reference model and the scoreboard check data, CQEs and every frame as in every test.
class omr_e2e_cold_key_idle extends omr_e2e_base;
  localparam int unsigned LEN = 4096;
  omr_e2e_tx_idle_mon mon;
  int unsigned        n_hot;
  int unsigned        per;
  int unsigned        n_cold;
  bit                 rand_walk;
  int unsigned        walk_lat;
  int unsigned        walk_min;
  int unsigned        walk_max;
  int unsigned        cold_len;
  bit                 cold_first;
  int unsigned        win_skip;
  int unsigned        qp_timeout;
  // Pattern tags: model message id -> connection index, message index on it
  int unsigned        tag_conn[longint unsigned];
  int unsigned        tag_msg [longint unsigned];
  int unsigned        n_frames_checked;
  int unsigned        n_frames_bad;
  // Cold key entry addresses on A; the cycle of the first read of one (0: none yet)
  longint unsigned    cold_ka[$];
  longint unsigned    t_walk;

  function new(string name, omr_env env);
    super.new(name, env);
    n_hot     = plusarg_int("hot", 64);
    per       = plusarg_int("per", 4);
    n_cold    = plusarg_int("cold", 1);
    rand_walk = plusarg_int("rand_walk", 0) != 0;
    walk_lat  = plusarg_int("walk_lat", 2000);
    walk_min  = plusarg_int("walk_min", 200);
    walk_max  = plusarg_int("walk_max", 3000);
    cold_len  = plusarg_int("cold_len", LEN);
    cold_first = plusarg_int("cold_first", 0) != 0;
    win_skip  = plusarg_int("win_skip", 0);
    qp_timeout = plusarg_int("timeout", 0);
    if (cold_len < 1) cold_len = 1;
    if (n_cold < 1) n_cold = 1;
    if (n_hot + n_cold > omr_tb_cfg_pkg::NUM_QP / 2) n_hot = omr_tb_cfg_pkg::NUM_QP / 2 - n_cold;
    mon = new("tx_idle", this, env.node[0].mac);
    env.add_extension(mon);
  endfunction

  virtual function void configure();
    super.configure();
    for (int i = 0; i < 2; i++) begin
      env.node[i].mac.tx_pace_gbps = omr_tb_cfg_pkg::LINK_GBPS;
      env.node[i].mac.rx_pace_gbps = omr_tb_cfg_pkg::LINK_GBPS;
    end
    env.node[0].fw.sched_burst = plusarg_int("burst", 2);
  endfunction

  virtual function void shape_qps(omr_e2e_conn c);
    if (qp_timeout != 0) for (int s = 0; s < 2; s++) c.qp[s].timeout = 16'(qp_timeout);
  endfunction

  // The pattern byte at message offset `off` of message j on connection c.
  static function byte unsigned pat(int unsigned c, int unsigned j, int unsigned off);
    int unsigned w = off / 8;
    case (off % 8)
      0: return 8'hA5;
      1: return 8'(c);
      2: return 8'(c >> 8);
      3: return 8'(j);
      4: return 8'(j >> 8);
      5: return 8'(w);
      6: return 8'(w >> 8);
      default: return 8'h5A;
    endcase
  endfunction

  // Writes n bytes of message j of connection c's pattern at va of region mr on A.
  function void write_pat(omr_mr mr, bit [63:0] va, int unsigned c, int unsigned j,
                          int unsigned n = LEN);
    byte unsigned b[$];
    for (int unsigned o = 0; o < n; o++) b.push_back(pat(c, j, o));
    mr.write_va(env.node[0].mem, va, b);
  endfunction

  // A 4 KB Write of connection c from va (pattern-tagged as message j of c).
  task post_tagged(int unsigned c, int unsigned j, omr_mr smr, bit [63:0] va, bit do_ring,
                   output omr_ref_msg m);
    omr_wqe w;
    omr_mr  dmr;
    write_pat(smr, va, c, j);
    w       = new_wqe(`OMR_WOP_WRITE);
    w.flags = 8'(1 << `OMR_WQF_SIGNALED);
    w.raddr = dst_area(1, LEN, 1'b0, dmr);
    w.rkey  = dmr.key();
    w.add_sge(va, LEN, smr.key());
    post(conns[c], 0, w, 1'b0, m);
    tag_conn[m.id] = c;
    tag_msg[m.id]  = j;
    if (do_ring) ring(conns[c], 0);
  endtask

  // Frame checker: every data frame of a tagged Write against the pattern its header names.
  task check_frames();
    omr_channel #(omr_frame) ch = env.node[0].mac.tx_pub.subscribe("cold_key_idle.frames");
    omr_frame                f;
    omr_pkt                  p;
    omr_ref_qp               q;
    omr_ref_msg              m;
    int unsigned             k;
    int unsigned             base;
    int unsigned             bad;
    forever begin
      ch.get(f);
      p = omr_wire::parse(f.data);
      if (!p.is_transport || p.opcode == `OMR_OPC_ACK) continue;
      m = null;
      foreach (conns[c])
      if (32'(conns[c].qp[1].qid) == p.dqpn)
        m = model.msg_of_psn(0, conns[c].qp[0].qid, p.psn[23:0]);
      if (m == null || !tag_conn.exists(m.id)) continue;
      k    = 32'(24'(p.psn[23:0] - m.first_psn));
      base = k * m.mtu;
      bad  = 0;
      foreach (p.payload[i]) begin
        if (p.payload[i] != pat(tag_conn[m.id], tag_msg[m.id], base + i)) begin
          if (bad == 0 && n_frames_bad < 5) begin
            int unsigned w0 = (i / 8) * 8;
            error($sformatf(
                  {"frame QPN %0d PSN 0x%06h (connection %0d message %0d packet %0d): payload ",
                   "byte %0d is 0x%02h, expected 0x%02h; its word reads connection %0d ",
                   "message %0d word %0d"},
                  p.dqpn, p.psn[23:0], tag_conn[m.id], tag_msg[m.id], k, i, p.payload[i],
                  pat(tag_conn[m.id], tag_msg[m.id], base + i),
                  (w0 + 2 < p.payload.size()) ? {p.payload[w0+2], p.payload[w0+1]} : 0,
                  (w0 + 4 < p.payload.size()) ? {p.payload[w0+4], p.payload[w0+3]} : 0,
                  (w0 + 6 < p.payload.size()) ? {p.payload[w0+6], p.payload[w0+5]} : 0));
          end
          bad++;
        end
      end
      void'(check(bad == 0, $sformatf("frame QPN %0d PSN 0x%06h: payload of its header's packet",
                                      p.dqpn, p.psn[23:0])));
      n_frames_checked++;
      if (bad != 0) n_frames_bad++;
    end
  endtask

  // Opens the idle window at the first read of a cold key entry, for win cycles.
  task walk_window(int unsigned win, int unsigned skip);
    omr_channel #(omr_axi_burst) ch = env.node[0].mem.rd_pub.subscribe("cold_key_idle.rd");
    omr_axi_burst                b;
    bit                          hit = 1'b0;
    while (!hit) begin
      ch.get(b);
      foreach (cold_ka[k])
      if (b.addr < cold_ka[k] + `OMR_KEY_BYTES &&
          b.addr + 64'(b.beats * b.size_bytes) > cold_ka[k])
        hit = 1'b1;
    end
    t_walk = b.accept_cycle;
    if (skip != 0) env.wait_core(skip);
    mon.active = 1'b1;
    env.wait_core(win - skip);
    mon.active = 1'b0;
  endtask

  virtual task body();
    omr_cq            cq;
    omr_wqe           w;
    omr_ref_msg       m;
    omr_ref_msg       cold_m[$];
    omr_mr            hmr;
    omr_mr            cmr;
    omr_mr            dmr;
    omr_axi_lat_range lr    [$];
    int unsigned      lat   [$];
    omr_fw_agent      fa = env.node[0].fw;
    int unsigned      code = $clog2(omr_tb_cfg_pkg::MAX_MTU / 256);
    longint unsigned  total;
    int unsigned      pkts;
    longint unsigned  ka;
    longint unsigned  t0;
    int unsigned      win = 0;
    bit               pending_at_end;
    bit               win_done = 1'b0;
    info($sformatf("cold key walks: %0d hot connections x %0d Writes of 4 KB, %0d cold, %s",
                   n_hot, per, n_cold,
                   rand_walk ? $sformatf("walks of %0d to %0d cycles", walk_min, walk_max) :
                       $sformatf("walk of %0d cycles", walk_lat)));
    push_pct        = 0;
    max_outstanding = per + 1;
    setup_eq();
    for (int i = 0; i < 2; i++) begin
      make_cq(i, 0, 12, 1'b1, cq);
      make_cq(i, 1, 12, 1'b1, cq);
    end
    connect(n_hot + n_cold, int'(code), 1'b0, 0, 1);
    make_regions(0, 1, 65536, 1, 65536);
    make_regions(1, 1, 65536, 1,
                 n_hot * (per + 1) * (LEN + 256) + n_cold * (cold_len + 256) + 65536);
    // The hot source region: one key for every hot Write.
    hmr = fa.register_region(64'h0000_6400_0000_0000, 64'(n_hot * per * LEN), pd,
                             8'(1 << `OMR_KR_LOCAL_READ));
    env.enable();
    fork
      check_frames();
    join_none
    // Warm-up: one Write per hot connection from the hot region (its key cached).
    env.wd.set_note("warm-up Writes");
    for (int unsigned c = 0; c < n_hot; c++)
      post_tagged(c, 0, hmr, hmr.va + 64'(c * per * LEN), 1'b1, m);
    for (int unsigned c = 0; c < n_hot; c++) wait_conn_idle(conns[c], 0, "warm-up Writes");
    // The hot Writes, all in DRAM, then one doorbell per connection.
    for (int unsigned c = 0; c < n_hot; c++)
      for (int unsigned j = 0; j < per; j++) begin
        int unsigned off = (c * per + j) * LEN;
        post_tagged(c, j + 1, hmr, hmr.va + 64'(off), 1'b0, m);
      end
    // Cold regions, their key entries read late.
    for (int unsigned k = 0; k < n_cold; k++) begin
      int unsigned l = rand_walk ? rng.range(walk_min, walk_max) : walk_lat;
      cmr = fa.register_region(64'h0000_6600_0000_0000 + (64'(k) << 24),
                               64'(cold_len) + 64'(LEN), pd, 8'(1 << `OMR_KR_LOCAL_READ));
      ka  = fa.key_base + 64'(cmr.index) * `OMR_KEY_BYTES;
      cold_ka.push_back(ka);
      lr.push_back(env.node[0].mem.add_lat_range(ka, ka + `OMR_KEY_BYTES, l, 0));
      lat.push_back(l);
      if (l > win) win = l;
      write_pat(cmr, cmr.va, n_hot + k, 0, cold_len);
      w       = new_wqe(`OMR_WOP_WRITE);
      w.flags = 8'(1 << `OMR_WQF_SIGNALED);
      w.raddr = dst_area(1, cold_len, 1'b0, dmr);
      w.rkey  = dmr.key();
      w.add_sge(cmr.va, cold_len, cmr.key());
      post(conns[n_hot+k], 0, w, 1'b0, m);
      tag_conn[m.id] = n_hot + k;
      tag_msg[m.id]  = 0;
      cold_m.push_back(m);
    end
    pkts  = (LEN + conns[0].qp[0].mtu() - 1) / conns[0].qp[0].mtu();
    total = 64'(n_hot) * 64'(per) * 64'(pkts);
    if (win_skip >= win) begin
      error($sformatf("+win_skip=%0d leaves no idle window (longest walk %0d cycles)",
                      win_skip, win));
      win_skip = 0;
    end
    mon.sent = 0;
    if (cold_first) begin
      env.wd.set_note("cold Writes, then the hot doorbells");
      // The window task watches the memory reads from before the first cold doorbell.
      fork
        begin
          walk_window(win, win_skip);
          win_done = 1'b1;
        end
      join_none
      foreach (cold_m[k]) ring(conns[n_hot+k], 0);
      for (int unsigned c = 0; c < n_hot; c++) ring(conns[c], 0);
      mon.posted = total;
      wait (win_done);
    end else begin
      env.wd.set_note("hot doorbells, then the cold Writes");
      for (int unsigned c = 0; c < n_hot; c++) ring(conns[c], 0);
      mon.posted = total;
      while (mon.sent < total / 10) env.wait_core(1);
      foreach (cold_m[k]) ring(conns[n_hot+k], 0);
      walk_window(win, win_skip);
    end
    t0 = cold_m[0].t_db;
    pending_at_end = mon.pending();
    info($sformatf(
         {"walk window: %0d core cycles from cycle %0d (the first cold key read) + %0d ",
          "(first cold doorbell %0d); %0d of %0d frames sent"},
         win - win_skip, t_walk, win_skip, t0, mon.sent, mon.posted));
    drain_traffic("cold key walks");
    finish_e2e();
    void'(check(pending_at_end, "hot work still pending at the end of the walk window"));
    if (check(mon.cyc_ready_pending != 0, $sformatf(
              "idle measurement: %0d cycles with tready high and work pending in the window",
              mon.cyc_ready_pending))) begin
      $display("MEASURE cold_walk_tx_idle_pct_%s %0.3f percent", omr_tb_cfg_pkg::CFG_NAME,
               mon.idle_pct());
      info($sformatf("window: %0d mac_clk cycles, %0d with tready high and work pending, %0d idle",
                     mon.cyc_total, mon.cyc_ready_pending, mon.cyc_idle));
      if (omr_tb_cfg_pkg::CFG_NAME == "enclosure_100g")
        void'(check(mon.idle_pct() < 3.0, $sformatf(
                    "target: hot QPs' TX idle under 3%% during the walk; measured %0.3f%%",
                    mon.idle_pct())));
    end
    foreach (cold_m[k]) begin
      void'(check(lr[k].hits > 0, $sformatf("cold key %0d: its entry was read late", k)));
      void'(check(cold_m[k].t_tx_first != 0 && cold_m[k].t_tx_first - cold_m[k].t_db >=
                  64'(lat[k]), $sformatf(
                  "cold Write %0d: first TX %0d cycles after its doorbell, walk latency %0d",
                  k, cold_m[k].t_tx_first - cold_m[k].t_db, lat[k])));
    end
    info($sformatf("frame checker: %0d frames checked, %0d with a wrong payload",
                   n_frames_checked, n_frames_bad));
    void'(check(64'(n_frames_checked) >= total, $sformatf(
                "frame checker: %0d tagged frames checked (at least the %0d hot ones)",
                n_frames_checked, total)));
  endtask
endclass
