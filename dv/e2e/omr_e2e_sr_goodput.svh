// omr_e2e_sr_goodput: the selective-repeat goodput target (requirements, Targets at
// enclosure-100g: selective repeat at one drop per 1,000 packets, 4 KB Write goodput at least
// 90% of the loss-free rate). +test=sr_goodput.
// Phases, one after the other, on +qps [8] connections with SR_MODE set on both QPs, each
// phase signaled single-packet 4 KB Writes (MTU 4096) spread evenly over the connections, both
// MACs paced at the configuration's port rate:
//   lossfree  +free_frames [128] Writes, no loss;
//   sr        +margin [64] + +drops [1] x +drop_every [1000] + +margin Writes: the first
//             +margin of A's data frames of the phase pass, then the link model's periodic
//             drop (add_drop_one_in) takes exactly one of every +drop_every of A's data frames
//             (first copies and repeats alike, as the link sees them), at a position in each
//             block drawn from the seed, +drops times; the frames after the last block pass;
//   gbn       with +gbn=1 only: the same as sr on connections with SR_MODE clear (a figure
//             beside the target, no verdict).
// Only the data direction loses frames (the target speaks of dropped packets; ACKs are not
// dropped).
// Goodput of a phase: payload bytes acknowledged per core_clk cycle over its steady state,
// from the ACK stamps of the frame checker (the first ACK frame of B that covers a message):
// with the phase's N Writes in ACK order and tl, th the ACK stamps of the Writes at index
// +margin / 2 and N - 1 - +margin / 2, the bytes of the Writes whose stamp is after tl and
// not after th, divided by th - tl. The lossy phase's drops fall among its frames +margin to
// N - +margin, and a drop is recovered within a few frames of the same connection (the NAK of
// its gap when the connection's next packet arrives; each connection has a packet every
// +qps frames or so), so the window holds every drop and its recovery: the figure averages
// over +drops drops, one in each +drop_every frames of the window (the default: one drop in
// a window of about 1,000 frames; each more drop adds 1,000 Writes, about 134,000 core cycles
// at 100 Gb/s).
//   MEASURE sr_goodput_lossfree_<config>, sr_goodput_sr_<config> [, sr_goodput_gbn_<config>]
//           (bytes per core_clk cycle)
//   MEASURE sr_goodput_ratio_<config>  (sr / lossfree; target at least 0.90, checked)
//   MEASURE gbn_goodput_ratio_<config> (with +gbn=1: gbn / lossfree; no verdict)
//   MEASURE sr_goodput_repeats_<phase>_<config> (data frames A sent again in the phase)
// Each connection's sender posts its Writes with flow control (+outstanding [16] in flight)
// and rings the doorbell after each. Each connection writes +slots [8] destination areas in
// turn, slot i always from the same 4 KB of source, so memory stays small, the final contents
// are known and a packet placed in another slot shows as wrong bytes (a lost write to a slot
// written again later is not seen in the final memory; the frame checker and the write-burst
// check see every packet and every write). Every message is also checked by the reference
// model and the scoreboard (data, CQEs, every frame and write burst).
class omr_e2e_sr_goodput extends omr_e2e_base;
  localparam real TARGET_RATIO = 0.90;
  localparam int unsigned LEN = 4096;
  int unsigned n_qps;
  int unsigned free_frames;
  int unsigned n_drops;
  int unsigned margin;
  int unsigned n_slots;
  int unsigned drop_every;
  bit          gbn;
  // Per connection c and slot s (index c * n_slots + s): destination VA and source VA; the
  // destination region's rkey.
  bit [63:0] slot_va [$];
  bit [63:0] src_va  [$];
  bit [31:0] dst_key;
  omr_ref_msg phase_msgs[$];
  int unsigned n_data_tx;
  int unsigned n_repeat;
  bit counting;
  bit seen_psn[string];

  function new(string name, omr_env env);
    super.new(name, env);
    n_qps       = plusarg_int("qps", 8);
    free_frames = plusarg_int("free_frames", 128);
    n_drops     = plusarg_int("drops", 1);
    margin      = plusarg_int("margin", 64);
    n_slots     = plusarg_int("slots", 8);
    drop_every  = plusarg_int("drop_every", 1000);
    gbn         = plusarg_int("gbn", 0) != 0;
    if (n_qps < 1) n_qps = 1;
    if (n_drops < 1) n_drops = 1;
    if (margin < 16) margin = 16;
    if (free_frames < 2 * margin) free_frames = 2 * margin;
    if (2 * n_qps > omr_tb_cfg_pkg::NUM_QP / 2) n_qps = omr_tb_cfg_pkg::NUM_QP / 4;
    if (n_slots < 1) n_slots = 1;
    if (drop_every < 2) drop_every = 2;
    max_outstanding = plusarg_int("outstanding", 16);
    push_pct        = 0;
  endfunction

  virtual function void configure();
    super.configure();
    for (int i = 0; i < 2; i++) begin
      env.node[i].mac.tx_pace_gbps = omr_tb_cfg_pkg::LINK_GBPS;
      env.node[i].mac.rx_pace_gbps = omr_tb_cfg_pkg::LINK_GBPS;
    end
  endfunction

  // Counts A's data frames to the phase's responders and the repeats among them (a PSN of a
  // responder QP seen before).
  task count_tx();
    omr_channel #(omr_frame) ch = env.node[0].mac.tx_pub.subscribe("sr_goodput.tx");
    omr_frame f;
    omr_pkt p;
    string k;
    forever begin
      ch.get(f);
      if (!counting) continue;
      p = omr_wire::parse(f.data);
      if (!p.is_transport || p.opcode == `OMR_OPC_ACK) continue;
      k = $sformatf("%0d/%06h", p.dqpn, p.psn[23:0]);
      n_data_tx++;
      if (seen_psn.exists(k)) n_repeat++;
      else seen_psn[k] = 1'b1;
    end
  endtask

  task sender(omr_e2e_conn c, int unsigned ci, int unsigned n_writes);
    omr_wqe     w;
    omr_ref_msg m;
    for (int unsigned k = 0; k < n_writes; k++) begin
      int unsigned s = k % n_slots;
      w       = new_wqe(`OMR_WOP_WRITE);
      w.flags = 8'(1 << `OMR_WQF_SIGNALED);
      w.raddr = slot_va[ci*n_slots+s];
      w.rkey  = dst_key;
      w.add_sge(src_va[ci*n_slots+s], LEN, src[0][0].key());
      post(c, 0, w, 1'b0, m);
      phase_msgs.push_back(m);
      ring(c, 0);
    end
  endtask

  // Runs one phase of about `frames` Writes on connections [first, first + n_qps); returns
  // its goodput (0 when it cannot be measured, which is an error).
  task run_phase(string phase, int unsigned first, bit lossy, int unsigned frames,
                 output real goodput);
    int              rule = -1;
    int unsigned     n_writes = (frames + n_qps - 1) / n_qps;
    int unsigned     total = n_qps * n_writes;
    longint unsigned t      [$];
    longint unsigned t10;
    longint unsigned t90;
    int unsigned     lo;
    int unsigned     hi;
    longint unsigned bytes = 0;
    int unsigned     unacked = 0;
    goodput = 0.0;
    phase_msgs.delete();
    seen_psn.delete();
    n_data_tx = 0;
    n_repeat  = 0;
    // The periodic drop: after the first margin of the phase's data frames, one in every
    // drop_every, n_drops times (header).
    if (lossy)
      rule = env.link.add_drop_one_in(0, -1, omr_link_model::DROP_DATA, drop_every, n_drops,
                                      margin);
    info($sformatf(
         "phase %s: %0d connections (SR_MODE %0d) x %0d Writes of %0d bytes, %0d drops planned",
         phase,
         n_qps,
         conns[first].qp[0].sr_mode,
         n_writes,
         LEN,
         lossy ? n_drops : 0
         ));
    env.wd.set_note({"goodput phase ", phase});
    counting = 1'b1;
    fork
      begin
        for (int unsigned c = first; c < first + n_qps; c++) begin
          automatic omr_e2e_conn cc = conns[c];
          automatic int unsigned ci = c;
          fork
            sender(cc, ci, n_writes);
          join_none
        end
        wait fork;
      end
    join
    drain_traffic({"goodput phase ", phase});
    counting = 1'b0;
    if (lossy) begin
      void'(check(
          env.link.rule_dropped(rule) == n_drops,
          $sformatf(
              "phase %s: the periodic drop took %0d frames of %0d seen (expected %0d)",
              phase,
              env.link.rule_dropped(rule),
              env.link.rule_seen(rule),
              n_drops)
      ));
      void'(check(
          env.link.rule_seen(rule) >= margin + n_drops * drop_every,
          $sformatf(
              "phase %s: %0d data frames seen, fewer than the margin (%0d) and %0d blocks",
              phase,
              env.link.rule_seen(rule),
              margin,
              n_drops)
      ));
      env.link.end_drop(rule);
    end
    foreach (phase_msgs[i]) begin
      if (phase_msgs[i].t_ack == 0) unacked++;
      else t.push_back(phase_msgs[i].t_ack);
    end
    if (!check(
            unacked == 0 && t.size() == total,
            $sformatf(
                "phase %s: %0d of %0d Writes have an ACK stamp", phase, t.size(), total)
        ))
      return;
    t.sort();
    lo  = margin / 2;
    hi  = total - 1 - margin / 2;
    t10 = t[lo];
    t90 = t[hi];
    foreach (phase_msgs[i])
    if (phase_msgs[i].t_ack > t10 && phase_msgs[i].t_ack <= t90)
      bytes += 64'(phase_msgs[i].len);
    if (!check(
            t90 > t10 && bytes != 0,
            $sformatf(
                "phase %s: steady-state window of %0d cycles with %0d bytes",
                phase,
                t90 - t10,
                bytes)
        ))
      return;
    goodput = real'(bytes) / real'(t90 - t10);
    info($sformatf(
         "phase %s: %0d bytes acknowledged in %0d cycles (ACK stamps %0d..%0d); %0d data frames, %0d repeats",
         phase,
         bytes,
         t90 - t10,
         t10,
         t90,
         n_data_tx,
         n_repeat
         ));
    $display("MEASURE sr_goodput_%s_%s %0.3f bytes_per_core_cycle", phase, omr_tb_cfg_pkg::CFG_NAME,
             goodput);
    $display("MEASURE sr_goodput_repeats_%s_%s %0d frames", phase, omr_tb_cfg_pkg::CFG_NAME,
             n_repeat);
  endtask

  virtual task body();
    omr_cq cq;
    omr_mr dmr;
    real   g_free;
    real   g_sr;
    real   g_gbn;
    int unsigned code = $clog2(omr_tb_cfg_pkg::MAX_MTU / 256);
    int unsigned lossy_frames = 2 * margin + n_drops * drop_every;
    info($sformatf(
         {"selective-repeat goodput: %0d connections, %0d loss-free and %0d lossy Writes, %0d ",
          "drops, MACs paced at %0d Gb/s"},
         n_qps,
         free_frames,
         lossy_frames,
         n_drops,
         omr_tb_cfg_pkg::LINK_GBPS
         ));
    if (omr_tb_cfg_pkg::MAX_MTU != LEN)
      info("the configuration's largest MTU is below 4 KB: each Write takes several packets");
    setup_eq();
    for (int i = 0; i < 2; i++) begin
      make_cq(i, 0, 12, 1'b1, cq);
      make_cq(i, 1, 12, 1'b1, cq);
    end
    sr = 1'b1;
    connect(n_qps, int'(code), 1'b0, 0, 1);
    sr = 1'b0;
    if (gbn) connect(n_qps, int'(code), 1'b0, 0, 1);
    make_regions(0, 1, conns.size() * n_slots * LEN + 8192, 1, 65536);
    make_regions(1, 1, 65536, 1, conns.size() * n_slots * (LEN + 256) + 65536);
    env.enable();
    foreach (conns[c]) begin
      for (int unsigned s = 0; s < n_slots; s++) begin
        longint unsigned off = (64'(c) * 64'(n_slots) + 64'(s)) * 64'(LEN);
        slot_va.push_back(dst_area(1, LEN, 1'b0, dmr));
        src_va.push_back(src[0][0].va + off);
      end
    end
    dst_key = dmr.key();
    fork
      count_tx();
    join_none
    run_phase("lossfree", 0, 1'b0, free_frames, g_free);
    run_phase("sr", 0, 1'b1, lossy_frames, g_sr);
    if (gbn) run_phase("gbn", n_qps, 1'b1, lossy_frames, g_gbn);
    finish_e2e();
    if (check(
            g_free > 0.0 && g_sr > 0.0 && (!gbn || g_gbn > 0.0), "goodput measured in every phase"
        )) begin
      $display("MEASURE sr_goodput_ratio_%s %0.4f ratio", omr_tb_cfg_pkg::CFG_NAME, g_sr / g_free);
      if (gbn)
        $display("MEASURE gbn_goodput_ratio_%s %0.4f ratio", omr_tb_cfg_pkg::CFG_NAME,
                 g_gbn / g_free);
      void'(check(
          g_sr / g_free >= TARGET_RATIO,
          $sformatf(
              "target: selective-repeat goodput at least %0.2f of the loss-free rate; measured %0.4f",
              TARGET_RATIO,
              g_sr / g_free)
      ));
    end
  endtask
endclass
