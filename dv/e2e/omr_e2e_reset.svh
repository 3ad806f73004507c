// omr_e2e_reset (+test=reset): a reset under traffic, mid-frame, then a re-initialisation and
// new traffic that must run whole (Integration guide, Clocks and resets and Bring-up
// sequence; Architecture, Top level, clocks and resets: either reset may be asserted while
// the other domain runs, and the other side then sees a clean frame boundary).
// Part 1: +qps=N [4] connections each post +msgs=N [4] Writes of 12,000 bytes in two SGEs from
// A to B; once A has sent 4 frames the scoreboard's pollers are stopped, and once A's TX port
// is inside a frame both instances get, by +mode:
//   core  core_rst for 16 core_clk cycles, mac_rst low;
//   mac   mac_rst for 16 mac_clk cycles, core_rst low;
//   both  core_rst, then mac_rst 5 core_clk cycles later, core_rst released first, mac_rst 16
//         mac_clk cycles after (overlapping, not together).
// The results of part 1 are not defined by the reset: the model forgets them and the frame
// checker counts, without checking, the frames until the re-initialisation. Checked: A's TX
// port was inside a frame at the reset and that frame ends within 3,000 cycles (completed,
// marked or cut); after a core_clk reset CTRL[0] reads 0 on both instances (its
// reset value; the count of frames A still sends is printed); the bound checkers hold
// throughout. Part 2: power-up reset of both instances, bring-up steps 1 and 2, new CQs, event
// rings, regions and connections, and Writes, Writes with immediate and Sends, each checked by
// the scoreboard against the model (CQEs, memory, every frame and write burst).
class omr_e2e_reset extends omr_e2e_base;
  string       mode;
  int unsigned n_qps;
  int unsigned n_msgs;

  function new(string name, omr_env env);
    super.new(name, env);
    mode   = plusarg_str("mode", "both");
    n_qps  = plusarg_int("qps", 4);
    n_msgs = plusarg_int("msgs", 4);
  endfunction

  // Both instances' resets of the chosen mode. The instances share core_clk and mac_clk, so
  // one sequence drives both (no parallel calls of one task).
  task reset_mid_frame();
    case (mode)
      "core": begin
        foreach (env.node[k]) env.node[k].rst_vif.core_rst <= 1'b1;
        repeat (16) @(posedge env.node[0].rst_vif.core_clk);
        foreach (env.node[k]) env.node[k].rst_vif.core_rst <= 1'b0;
      end
      "mac": begin
        foreach (env.node[k]) env.node[k].rst_vif.mac_rst <= 1'b1;
        repeat (16) @(posedge env.node[0].rst_vif.mac_clk);
        foreach (env.node[k]) env.node[k].rst_vif.mac_rst <= 1'b0;
      end
      default: begin
        foreach (env.node[k]) env.node[k].rst_vif.core_rst <= 1'b1;
        repeat (5) @(posedge env.node[0].rst_vif.core_clk);
        foreach (env.node[k]) env.node[k].rst_vif.mac_rst <= 1'b1;
        repeat (11) @(posedge env.node[0].rst_vif.core_clk);
        foreach (env.node[k]) env.node[k].rst_vif.core_rst <= 1'b0;
        repeat (16) @(posedge env.node[0].rst_vif.mac_clk);
        foreach (env.node[k]) env.node[k].rst_vif.mac_rst <= 1'b0;
      end
    endcase
  endtask

  // Part 1: Writes from A to B that the reset cuts.
  task part1();
    omr_cq                  cq;
    omr_wqe                 w;
    omr_ref_msg             m;
    int unsigned            n = 0;
    bit                     in_frame;
    bit              [31:0] v;
    longint unsigned        nf;
    bit                     ended;
    setup_eq();
    for (int i = 0; i < 2; i++) begin
      make_cq(i, 0, 10, 1'b1, cq);
      make_cq(i, 1, 10, 1'b1, cq);
    end
    connect(n_qps, int'(`OMR_MTU_1024), 1'b0, 0, 1);
    make_regions(0, 2, 65536, 0, 0);
    make_regions(1, 0, 0, 1, n_qps * n_msgs * 12200 + 65536);
    env.enable();
    foreach (conns[c]) begin
      for (int unsigned k = 0; k < n_msgs; k++) begin
        w = write_wqe(conns[c], 0, 1'b0, 12000, 2, 1'b1);
        w.flags |= 8'(1 << `OMR_WQF_SIGNALED);
        post(conns[c], 0, w, 1'b0, m);
      end
      ring(conns[c], 0);
    end
    env.wd.set_note("reset test: A's first frames");
    while (env.node[0].mac.n_tx_frames < 4 && n < 200000) begin
      @(posedge env.core.clk);
      n++;
    end
    // The pollers stop within 1,000 cycles, so that no AXI4-Lite access is cut by the reset.
    sb.new_epoch();
    model.forget();
    sb.pkts.ignore = 1'b1;
    env.wait_core(1200);
    env.wd.set_note("reset test: A's TX inside a frame");
    n = 0;
    while (!env.node[0].mac.tx_in_frame && n < 200000) begin
      @(posedge env.core.clk);
      n++;
    end
    in_frame = env.node[0].mac.tx_in_frame;
    void'(check(in_frame, $sformatf("reset %s: A's TX port inside a frame at the reset", mode)));
    info($sformatf(
         "reset %s under traffic at cycle %0d (A: %0d frames sent, %0d aborted)",
         mode,
         env.core.cycle,
         env.node[0].mac.n_tx_frames,
         env.node[0].mac.n_tx_aborted
         ));
    env.wd.set_note($sformatf("reset test: %s reset", mode));
    nf = env.node[0].mac.n_tx_frames;
    reset_mid_frame();
    // A core_clk reset returns CTRL to its reset value (Register map: CTRL reset 0), so the
    // instance sends nothing new until firmware enables it again.
    if (mode != "mac") begin
      for (int i = 0; i < 2; i++) begin
        env.node[i].axil.init();
        env.node[i].fw.rd(omr_fw_agent::greg(`OMR_R_CTRL), v);
        void'(check(
            v[0] == 1'b0,
            $sformatf(
                "reset %s: %s CTRL[0] reads 0 after the core_clk reset (read 0x%08h)",
                mode,
                env.node[i].label,
                v)
        ));
      end
    end
    // The frame in flight at the reset ends (completed, marked or cut at the MAC port).
    ended = 1'b0;
    for (int unsigned c = 0; c < 3000; c++) begin
      @(posedge env.core.clk);
      if (!env.node[0].mac.tx_in_frame || env.node[0].mac.n_tx_frames != nf) ended = 1'b1;
    end
    void'(check(
        ended,
        $sformatf(
            "reset %s: the frame A's TX port was in at the reset ended within 3,000 cycles", mode)
    ));
    if (mode != "mac")
      info($sformatf(
           "A sent %0d frames from the core_clk reset to 3,000 cycles after the CTRL read",
           env.node[0].mac.n_tx_frames - nf
           ));
    info($sformatf(
         "after the reset: A %0d frames sent, %0d aborted",
         env.node[0].mac.n_tx_frames,
         env.node[0].mac.n_tx_aborted
         ));
  endtask

  // Part 2: re-initialisation and traffic that must run whole.
  task part2();
    omr_cq       cq;
    omr_wqe      w;
    omr_ref_msg  m;
    int unsigned first = conns.size();
    int unsigned len;
    env.wd.set_note("reset test: re-initialisation");
    env.reset();
    env.bring_up();
    sb.pkts.ignore = 1'b0;
    for (int i = 0; i < 2; i++) begin
      src[i].delete();
      dst[i].delete();
      dst_used[i].delete();
    end
    setup_eq();
    for (int i = 0; i < 2; i++) begin
      make_cq(i, 0, 10, 1'b1, cq);
      make_cq(i, 1, 10, 1'b1, cq);
    end
    connect(n_qps, int'(`OMR_MTU_1024), 1'b0, 0, 1);
    make_regions(0, 2, 65536, 0, 0);
    make_regions(1, 0, 0, 1, n_qps * n_msgs * 12200 + 65536);
    env.enable();
    for (int unsigned c = first; c < conns.size(); c++) begin
      for (int unsigned k = 0; k < n_msgs; k++)
      if (k % 3 != 0) post_recv_for(conns[c], 1, (k % 3 == 1) ? 0 : 12000, 2, 1'b1);
      if (conns[c].recvs[1].size() != 0) ring_rq(conns[c], 1);
    end
    env.wd.set_note("reset test: traffic after the re-initialisation");
    for (int unsigned c = first; c < conns.size(); c++) begin
      for (int unsigned k = 0; k < n_msgs; k++) begin
        len = (k % 3 == 0) ? 12000 : (k % 3 == 1) ? 3000 : 12000;
        case (k % 3)
          0: w = write_wqe(conns[c], 0, 1'b0, len, 2, 1'b1);
          1: w = write_wqe(conns[c], 0, 1'b1, len, 2, 1'b1);
          default: w = send_wqe(conns[c], 0, 1'b0, len, 2, 1'b1);
        endcase
        w.flags |= 8'(1 << `OMR_WQF_SIGNALED);
        post(conns[c], 0, w, 1'b0, m);
      end
      ring(conns[c], 0);
    end
    drain_traffic("traffic after the reset");
    finish_e2e();
  endtask

  virtual task body();
    info($sformatf(
         "reset test, mode %s: %0d connections x %0d messages before and after", mode, n_qps, n_msgs
         ));
    if (!check(
            mode == "core" || mode == "mac" || mode == "both",
            {
              "+mode is core, mac or both: ", mode
            }
        ))
      return;
    part1();
    part2();
  endtask
endclass
