// omr_e2e_wake_win (+test=wake_win): queues parked on a full window, woken by the ACKs that
// reopen it, and queues parked on an empty token bucket, while many idle queues' ACKs arrive
// (WQE parser and segmenter, Checks before every packet and Packets: the window room is WINDOW
// - (NPSN - UNA_PSN), the packet that leaves no room asks for an ACK, a service that finds the
// window full stops with reason WINDOW; Doorbell scheduler, Table operations: a queue parked on
// a full window is enqueued by a kick, a queue parked on tokens only by its wake-up;
// Requester retransmission, ACK and NAK processing: the scheduler is kicked on progress;
// Rate-limiter wake-up and Token bucket wake tick).
// Groups of connections, all MTU 256, A sending, ACK_EVERY 0:
//   window  +win_qps [4] queues with WINDOW +window [4] PSNs, each +win_msgs [2] Writes of
//           +win_pkts [32] packets, posted at once;
//   rate    +rate_qps [4] queues with TOKEN_RATE +rate [128] bytes per tick and TOKEN_DEPTH
//           two packets (512 bytes), each one Write of +rate_pkts [16] packets;
//   idle    +idle_qps [48 at boot-25g, 128 at enclosure-100g] queues, each repeating until the
//           other groups are done: +idle_writes [4] one-packet 64-byte Writes posted and rung
//           at once, then a wait for their CQEs and 0 to 1,000 cycles: each queue sends its
//           messages in one service and is idle while their ACKs arrive.
// Checks, beside the scoreboard's (every CQE and byte) and the loss-free check (no NAK, no
// retransmit timeout, no rewind at A; nothing is lost on the link here): A's RX parser dropped
// no frame and A had no retransmit timeout (checked also when a drop keeps the loss-free check
// from applying); every window and rate message completed; for a window queue, every wake-up
// (an ACK that reaches A while the queue has WINDOW PSNs unacknowledged and more to send, to
// the queue's next new packet on A's TX port) within +wake_bound [2000] core_clk cycles, and
// each message's time from its first packet to its CQE at most ceil(packets / WINDOW) * (RTT +
// wake_bound), RTT the largest measured from a packet with the ack-request flag, its first
// beat on A's TX port, to the last beat of the ACK of its PSN at A's RX port, for that queue;
// for a rate queue, its message's time from first packet to last packet at least
// (bytes - depth) / rate - 1 ticks and at most (bytes - depth) / rate + 2 ticks plus
// +rate_slack [2000] cycles (the bucket starts full: Token bucket wake tick); the scheduler's
// event 8 (report: window full) counted at least once per window message and TPARK_COUNT and
// WAKE_COUNT equal at the end (every token park ended by its wake-up).
// wake_bound is a path allowance, not a figure of the specification: the unloaded path from an
// ACK's last RX beat to the woken queue's first TX beat is about a hundred cycles by the
// latency budgets of the Architecture (Targets and their measurement), and a lost kick is a
// queue that never resumes (its retransmit timer finds nothing unacknowledged and re-arms).
// Printed: MEASURE wake_win_wake_max_<config>, wake_win_rtt_max_<config>,
// wake_win_done_max_<config> (cycles; with the bound), wake_win_window_reports_<config>,
// wake_win_nowork_reports_<config> (scheduler events 8 and 7: services of queues with
// nothing to send), wake_win_token_parks_<config>.
class omr_e2e_wake_win extends omr_e2e_base;
  localparam int unsigned EV_NOWORK_RPT = 16 * `OMR_EVU_SCHED + 7;
  localparam int unsigned EV_WINDOW_RPT = 16 * `OMR_EVU_SCHED + 8;
  localparam bit [11:0] S_WAKE = 12'h05C;
  localparam bit [11:0] S_TPARK = 12'h060;
  localparam int unsigned LEN_IDLE = 64;
  int unsigned n_win;
  int unsigned window;
  int unsigned win_msgs;
  int unsigned win_pkts;
  int unsigned n_rate;
  int unsigned rate;
  int unsigned rate_pkts;
  int unsigned n_idle;
  int unsigned idle_writes;
  int unsigned wake_bound;
  int unsigned rate_slack;
  bit          busy;

  function new(string name, omr_env env);
    super.new(name, env);
    n_win       = plusarg_int("win_qps", 4);
    window      = plusarg_int("window", 4);
    win_msgs    = plusarg_int("win_msgs", 2);
    win_pkts    = plusarg_int("win_pkts", 32);
    n_rate      = plusarg_int("rate_qps", 4);
    rate        = plusarg_int("rate", 128);
    rate_pkts   = plusarg_int("rate_pkts", 16);
    n_idle      = plusarg_int("idle_qps", omr_tb_cfg_pkg::NUM_QP <= 64 ? 48 : 128);
    idle_writes = plusarg_int("idle_writes", 4);
    wake_bound  = plusarg_int("wake_bound", 2000);
    rate_slack  = plusarg_int("rate_slack", 2000);
    if (window < 1 || window > 127) begin
      error($sformatf("+window=%0d outside 1 .. 127", window));
      window = 4;
    end
    if (rate == 0) rate = 128;
    if (n_win + n_rate + n_idle + 3 > omr_tb_cfg_pkg::NUM_QP) begin
      n_idle = omr_tb_cfg_pkg::NUM_QP - n_win - n_rate - 3;
    end
  endfunction

  virtual function void shape_qps(omr_e2e_conn c);
    if (c.index < int'(n_win)) c.qp[0].window = 8'(window);
    else if (c.index < int'(n_win + n_rate)) begin
      c.qp[0].token_rate  = 16'(rate);
      c.qp[0].token_depth = 24'(512);
    end
  endfunction

  // An idle queue's rounds: idle_writes one-packet Writes rung at once, their CQEs, a pause.
  task idle_feeder(omr_e2e_conn c);
    omr_wqe     w;
    omr_ref_msg m;
    while (busy && !stall_seen) begin
      for (int unsigned k = 0; k < idle_writes; k++) begin
        w = write_wqe(c, 0, 1'b0, LEN_IDLE, 1, 1'b0);
        w.flags |= 8'(1 << `OMR_WQF_SIGNALED);
        post(c, 0, w, 1'b0, m);
      end
      ring(c, 0);
      wait_conn_idle(c, 0, $sformatf("%s: idle group round", c.name()));
      env.wait_core(rng.range(0, 1000));
    end
  endtask

  virtual task body();
    omr_cq           cq;
    omr_wqe          w;
    omr_ref_msg      m;
    omr_ref_msg      wmsg             [$];
    omr_ref_msg      rmsg             [$];
    omr_frame        fa               [$];
    omr_frame        fr               [$];
    omr_pkt          p;
    longint unsigned ctr              [3];
    bit       [31:0] wake_cnt;
    bit       [31:0] tpark_cnt;
    longint unsigned wake_max = 0;
    longint unsigned rtt_max_all = 0;
    longint unsigned done_max = 0;
    longint unsigned tick_c;
    int unsigned     n_wake = 0;
    setup_eq();
    for (int i = 0; i < 2; i++) begin
      make_cq(i, 0, 12, 1'b1, cq);
      make_cq(i, 1, 12, 1'b1, cq);
    end
    push_pct        = 0;
    max_outstanding = (win_msgs > idle_writes) ? win_msgs : idle_writes;
    connect(n_win + n_rate + n_idle, int'(`OMR_MTU_256), 1'b0, 0, 1);
    make_regions(0, 2, 65536, 1, 65536);
    make_regions(1, 1, 65536, 4, 4 << 20);
    env.node[0].fw.ctr_select(0, EV_WINDOW_RPT);
    env.node[0].fw.ctr_select(1, EV_NOWORK_RPT);
    env.node[0].fw.ctr_snapshot();
    tick_c = 64'(env.node[0].fw.tick);
    info($sformatf({"window parks: %0d queues of WINDOW %0d x %0d Writes of %0d packets; %0d ",
                    "queues at %0d bytes per tick x %0d packets; %0d idle queues x %0d ",
                    "one-packet Writes per round; TICK %0d"}, n_win, window, win_msgs, win_pkts,
                   n_rate, rate, rate_pkts, n_idle, idle_writes, tick_c));
    env.wd.set_note("enabling");
    env.enable();
    busy = 1'b1;
    for (int unsigned i = n_win + n_rate; i < conns.size(); i++) begin
      automatic omr_e2e_conn cc = conns[i];
      fork
        idle_feeder(cc);
      join_none
    end
    env.wait_core(2000);
    for (int unsigned i = 0; i < n_win; i++) begin
      for (int unsigned k = 0; k < win_msgs; k++) begin
        w = write_wqe(conns[i], 0, 1'b0, win_pkts * 256, 2, 1'b0);
        w.flags |= 8'(1 << `OMR_WQF_SIGNALED);
        post(conns[i], 0, w, 1'b0, m);
        wmsg.push_back(m);
      end
      ring(conns[i], 0);
    end
    for (int unsigned i = n_win; i < n_win + n_rate; i++) begin
      w = write_wqe(conns[i], 0, 1'b0, rate_pkts * 256, 1, 1'b0);
      w.flags |= 8'(1 << `OMR_WQF_SIGNALED);
      post(conns[i], 0, w, 1'b0, m);
      rmsg.push_back(m);
      ring(conns[i], 0);
    end
    env.wd.set_note("window and rate queues' CQEs while the idle group runs");
    for (int unsigned i = 0; i < n_win + n_rate; i++)
      wait_conn_idle(conns[i], 0, $sformatf("%s: its messages' CQEs", conns[i].name()));
    busy = 1'b0;
    drain_traffic("window and token parks beside idle-queue ACKs");

    // Frames of the run: A's TX (data) and A's RX (ACKs).
    drain(tx[0], fa);
    drain(rx[0], fr);
    for (int unsigned i = 0; i < n_win; i++) begin
      omr_e2e_conn     c = conns[i];
      longint unsigned t_tx      [int unsigned];
      bit              areq      [int unsigned];
      longint unsigned acks_t    [$];
      int unsigned     acks_k    [$];
      int unsigned     total = win_msgs * win_pkts;
      bit       [23:0] psn0 = wmsg[i*win_msgs].first_psn;
      longint unsigned rtt_max = 0;
      int unsigned     una = 0;
      t_tx.delete();
      areq.delete();
      acks_t.delete();
      acks_k.delete();
      rtt_max = 0;
      una     = 0;
      foreach (fa[j]) begin
        int unsigned k;
        p = omr_wire::parse(fa[j].data);
        if (!p.is_transport || p.opcode == `OMR_OPC_ACK || p.dqpn != 32'(c.qp[1].qid)) continue;
        k = 32'(24'(p.psn[23:0] - psn0));
        if (k >= total || t_tx.exists(k)) continue;
        t_tx[k] = fa[j].first_cycle;
        areq[k] = p.ack_req();
      end
      foreach (fr[j]) begin
        int unsigned k;
        p = omr_wire::parse(fr[j].data);
        if (!p.is_transport || p.opcode != `OMR_OPC_ACK || p.syndrome != `OMR_SYN_ACK ||
            p.dqpn != 32'(c.qp[0].qid))
          continue;
        k = 32'(24'(p.psn[23:0] - psn0));
        if (k >= total) continue;
        acks_t.push_back(fr[j].last_cycle);
        acks_k.push_back(k);
        if (t_tx.exists(k) && areq[k] && fr[j].last_cycle > t_tx[k] &&
            fr[j].last_cycle - t_tx[k] > rtt_max)
          rtt_max = fr[j].last_cycle - t_tx[k];
      end
      void'(check(t_tx.num() == total, $sformatf("%s: %0d of its %0d packets seen on A's TX port",
                                                 c.name(), t_tx.num(), total)));
      // Wake-ups: an ACK that finds WINDOW PSNs unacknowledged and more to send.
      foreach (acks_t[j]) begin
        int unsigned     sent = 0;
        longint unsigned t_next = 0;
        for (int unsigned k = 0; k < total; k++) begin
          if (t_tx.exists(k) && t_tx[k] < acks_t[j]) sent = k + 1;
          else if (t_tx.exists(k) && t_next == 0) t_next = t_tx[k];
        end
        if (sent - una >= window && sent < total && acks_k[j] + 1 > una) begin
          n_wake++;
          if (t_next == 0) begin
            void'(check(1'b0, $sformatf("%s: no packet after the ACK of PSN offset %0d",
                                        c.name(), acks_k[j])));
          end else begin
            if (t_next - acks_t[j] > wake_max) wake_max = t_next - acks_t[j];
            void'(check(t_next - acks_t[j] <= 64'(wake_bound), $sformatf(
                "%s: the window reopened by the ACK of PSN offset %0d at cycle %0d, the next packet %0d cycles later (at most %0d)",
                c.name(), acks_k[j], acks_t[j], t_next - acks_t[j], wake_bound)));
          end
        end
        if (acks_k[j] + 1 > una) una = acks_k[j] + 1;
      end
      if (rtt_max > rtt_max_all) rtt_max_all = rtt_max;
      for (int unsigned k = 0; k < win_msgs; k++) begin
        omr_ref_msg      mm = wmsg[i*win_msgs+k];
        int unsigned     rounds = (mm.npkts + window - 1) / window;
        longint unsigned lim = 64'(rounds) * (rtt_max + 64'(wake_bound));
        if (!check(mm.t_cqe != 0 && mm.t_tx_first != 0, $sformatf(
                "%s: window message %0d completed", c.name(), k)))
          continue;
        if (mm.t_cqe - mm.t_tx_first > done_max) done_max = mm.t_cqe - mm.t_tx_first;
        void'(check(mm.t_cqe - mm.t_tx_first <= lim, $sformatf(
            "%s: message %0d of %0d packets took %0d cycles from its first packet to its CQE, at most ceil(%0d / %0d) x (RTT %0d + %0d) = %0d",
            c.name(), k, mm.npkts, mm.t_cqe - mm.t_tx_first, mm.npkts, window, rtt_max,
            wake_bound, lim)));
      end
    end
    foreach (rmsg[i]) begin
      omr_ref_msg      mm = rmsg[i];
      longint unsigned need = (64'(mm.len) - 64'd512) / 64'(rate);
      longint unsigned lo = (need > 0 ? need - 1 : 0) * tick_c;
      longint unsigned hi = (need + 2) * tick_c + 64'(rate_slack);
      if (!check(mm.t_cqe != 0 && mm.t_tx_last > mm.t_tx_first, $sformatf(
              "%s: rate message completed", conns[n_win+i].name())))
        continue;
      void'(check(mm.t_tx_last - mm.t_tx_first >= lo && mm.t_tx_last - mm.t_tx_first <= hi,
                  $sformatf(
          "%s: %0d bytes at %0d bytes per tick, depth 512: first to last packet %0d cycles, in [%0d, %0d]",
          conns[n_win+i].name(), mm.len, rate, mm.t_tx_last - mm.t_tx_first, lo, hi)));
    end
    env.node[0].fw.ctr_snapshot();
    for (int k = 0; k < 2; k++) env.node[0].fw.ctr_read(k, ctr[k]);
    env.node[0].fw.rd(`OMR_RB_SCHED | 24'(S_WAKE), wake_cnt);
    env.node[0].fw.rd(`OMR_RB_SCHED | 24'(S_TPARK), tpark_cnt);
    void'(check(ctr[0] >= longint'(n_win * win_msgs), $sformatf(
        "A's scheduler reported window full %0d times (at least one per window message, %0d)",
        ctr[0], n_win * win_msgs)));
    void'(check(tpark_cnt == wake_cnt && tpark_cnt != 0, $sformatf(
        "token parks %0d, wake-ups %0d: every park ended by its wake-up", tpark_cnt, wake_cnt)));
    void'(check(n_wake != 0, $sformatf("window wake-ups seen (%0d)", n_wake)));
    // Nothing is lost on the link here: no frame may be lost at A's RX port and nothing may
    // time out (checked whether or not the loss-free check applies).
    void'(check(omr_retx_probe_data::rx_drops[0] == 0, $sformatf(
        "A's RX parser dropped no frame (%0d)", omr_retx_probe_data::rx_drops[0])));
    void'(check(omr_retx_probe_data::a_timeouts == 0, $sformatf(
        "no retransmit timeout at A (%0d)", omr_retx_probe_data::a_timeouts)));
    $display("MEASURE wake_win_wake_max_%s %0d cycles from a reopening ACK to the next packet (bound %0d, %0d wake-ups)",
             omr_tb_cfg_pkg::CFG_NAME, wake_max, wake_bound, n_wake);
    $display("MEASURE wake_win_rtt_max_%s %0d cycles", omr_tb_cfg_pkg::CFG_NAME, rtt_max_all);
    $display("MEASURE wake_win_done_max_%s %0d cycles from a window message's first packet to its CQE",
             omr_tb_cfg_pkg::CFG_NAME, done_max);
    $display("MEASURE wake_win_window_reports_%s %0d reports", omr_tb_cfg_pkg::CFG_NAME, ctr[0]);
    $display("MEASURE wake_win_nowork_reports_%s %0d reports", omr_tb_cfg_pkg::CFG_NAME, ctr[1]);
    $display("MEASURE wake_win_token_parks_%s %0d parks, %0d wake-ups", omr_tb_cfg_pkg::CFG_NAME,
             tpark_cnt, wake_cnt);
    finish_e2e();
  endtask
endclass
