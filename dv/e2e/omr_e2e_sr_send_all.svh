// omr_e2e_sr_send_all: selective repeat for every Send (+test=sr_send_all). Architecture,
// Paths (Retransmission): the responder of a selective-repeat queue places every packet inside
// its 128-PSN window out of order, Sends of later messages included (the WQE of a Send at
// RQ_CI + (MSN - RMSN) x stride), and its completion waits until the messages before it
// complete (receive CQEs in MSN order); Requester retransmission, Selective repeat: a NAK
// sequence resends the NAKed packet only, a timeout the oldest unacknowledged one.
// +qps [8] connections with SR_MODE set on both QPs, MTU 1024, each sending +msgs [48]
// single-packet messages of 1 byte to one MTU: Sends, Sends with immediate and Writes with
// immediate mixed (+wr_pct [25] percent Writes with immediate), +psn_wrap=1 starting every
// requester a few PSNs below 2^24. B posts every receive WQE first. Each sender keeps at most
// +outstanding [4] messages in flight and waits 50 to +gap [400] cycles between posts, so the
// offered load stays far below the responder's rate and B's RX parser drops nothing (checked).
// The link model's periodic drop (add_drop_one_in) takes exactly one of every +drop_every
// [100] of A's data frames, at positions drawn from the seed (first copies and repeats alike).
// Checks, besides the model's and the scoreboard's (data, CQEs):
//   * receive CQEs of B in MSN order per QP and written only once their message's packets
//     all arrived (omr_e2e_sr_cqe_mon);
//   * resends: for every PSN, the copies A sends are one plus the copies the link dropped (a
//     Send behind a gap that B placed out of order is never resent). The first PSN sent again
//     without its earlier copy lost is the first wrong event: reported with its cycle, and
//     with +stop=1 [1] the test ends there (an absent feature otherwise costs one retransmit
//     timeout per unmarked packet);
//   * the periodic drop took at least one frame; no RX parser drop at B.
// The deferred completions of a queue are taken to fit the responder's pool with at most
// +outstanding messages in flight per queue (the architecture leaves the pool's size to the
// Responder chapter). Not covered: an MSN wrap inside the window (the firmware agent sets no
// initial MSN; a wrap takes 2^24 messages).
class omr_e2e_sr_send_all extends omr_e2e_base;
  omr_e2e_sr_cqe_mon cqe_mon;
  int unsigned       n_qps;
  int unsigned       n_msgs;
  int unsigned       wr_pct;
  int unsigned       gap;
  int unsigned       drop_every;
  bit                psn_wrap;
  bit                stop;
  // Per frame key (destination QPN and PSN): copies A sent and copies the link dropped
  int unsigned       n_sent[string];
  int unsigned       n_lost[string];
  int unsigned       n_wrong;
  int unsigned       n_repeat;

  function new(string name, omr_env env);
    super.new(name, env);
    n_qps           = plusarg_int("qps", 8);
    n_msgs          = plusarg_int("msgs", 48);
    wr_pct          = plusarg_int("wr_pct", 25);
    gap             = plusarg_int("gap", 400);
    drop_every      = plusarg_int("drop_every", 100);
    psn_wrap        = plusarg_int("psn_wrap", 0) != 0;
    stop            = plusarg_int("stop", 1) != 0;
    max_outstanding = plusarg_int("outstanding", 4);
    push_pct        = 0;
    if (n_qps < 1) n_qps = 1;
    if (n_qps > omr_tb_cfg_pkg::NUM_QP / 2) n_qps = omr_tb_cfg_pkg::NUM_QP / 2;
    if (gap < 50) gap = 50;
    cqe_mon             = new("sr_cqe_mon", this, env, model, 1, 1);
    cqe_mon.expect_some = 1'b1;
    env.add_extension(cqe_mon);
  endfunction

  // Every decision of the link on A's data frames: copies sent and lost per PSN; a copy
  // after the first whose earlier copies were not all lost is a resend of a packet B had.
  task watch_link();
    omr_channel #(omr_link_event) ch = env.link.ev_pub.subscribe("sr_send_all.link");
    omr_link_event                ev;
    omr_pkt                       p;
    string                        k;
    forever begin
      ch.get(ev);
      if (ev.from != 0 || ev.action == "released") continue;
      p = omr_wire::parse(ev.frame.data);
      if (!p.is_transport || p.opcode == `OMR_OPC_ACK) continue;
      k = $sformatf("QPN %0d PSN 0x%06h", p.dqpn, p.psn[23:0]);
      if (!n_sent.exists(k)) begin
        n_sent[k] = 0;
        n_lost[k] = 0;
      end
      if (n_sent[k] != 0) n_repeat++;
      if (n_sent[k] > n_lost[k]) begin
        n_wrong++;
        if (n_wrong <= 5)
          error($sformatf(
                "%s sent again (copy %0d, cycle %0d): %0d of its %0d earlier copies delivered",
                k, n_sent[k] + 1, ev.frame.first_cycle, n_sent[k] - n_lost[k], n_sent[k]));
        if (stop) omr_report::fatal(full_name(), "first resend of a packet B had (+stop=1)");
      end
      n_sent[k]++;
      if (ev.action == "drop") n_lost[k]++;
    end
  endtask

  task sender(omr_e2e_conn c, int unsigned kinds[$], int unsigned lens[$]);
    omr_wqe     w;
    omr_ref_msg m;
    foreach (kinds[k]) begin
      if (kinds[k] == 2) w = write_wqe(c, 0, 1'b1, lens[k], 1, 1'b1);
      else w = send_wqe(c, 0, kinds[k] == 1, lens[k], 1, 1'b1);
      post(c, 0, w, 1'b0, m);
      ring(c, 0);
      env.wait_core(rng.range(50, gap));
    end
  endtask

  virtual task body();
    omr_cq       cq;
    int          rule;
    int unsigned kinds[int unsigned][$];
    int unsigned lens [int unsigned][$];
    int unsigned cnt  [string];
    int unsigned n_rx_drop = 0;
    info($sformatf(
         "selective repeat for every Send: %0d connections x %0d one-packet messages, 1 drop in %0d%s",
         n_qps, n_msgs, drop_every, psn_wrap ? ", PSN wrap" : ""));
    sr = 1'b1;
    setup_eq();
    for (int i = 0; i < 2; i++) begin
      make_cq(i, 0, 12, 1'b1, cq);
      make_cq(i, 1, 12, 1'b1, cq);
    end
    connect(n_qps, int'(`OMR_MTU_1024), psn_wrap, 0, 1);
    for (int i = 0; i < 2; i++) make_regions(i, 2, 65536, 2, 1 << 20);
    env.enable();
    // Receive WQEs first: one per message (a Write with immediate takes one too).
    foreach (conns[c]) begin
      int unsigned mtu = conns[c].qp[0].mtu();
      for (int unsigned k = 0; k < n_msgs; k++) begin
        kinds[c].push_back(rng.chance(wr_pct) ? 2 : rng.range(0, 1));
        lens[c].push_back(rng.range(1, mtu));
        if (kinds[c][k] == 2) post_recv_for(conns[c], 1, 0, 0, 1'b0);
        else post_recv_for(conns[c], 1, lens[c][k], 1, 1'b0);
      end
      ring_rq(conns[c], 1);
    end
    rule = env.link.add_drop_one_in(0, -1, omr_link_model::DROP_DATA, drop_every);
    fork
      watch_link();
    join_none
    env.wd.set_note("selective repeat for every Send: traffic");
    fork
      begin
        foreach (conns[c]) begin
          automatic int unsigned cc = c;
          fork
            sender(conns[cc], kinds[cc], lens[cc]);
          join_none
        end
        wait fork;
      end
    join
    drain_traffic("selective repeat for every Send");
    finish_e2e();
    info($sformatf("link: %0d of A's data frames dropped (%0d seen), %0d repeats, %0d wrong",
                   env.link.rule_dropped(rule), env.link.rule_seen(rule), n_repeat, n_wrong));
    void'(check(env.link.rule_dropped(rule) != 0, "the periodic drop took at least one frame"));
    void'(check(n_wrong == 0, $sformatf(
                "%0d packets sent again that B had received (selective repeat for every Send)",
                n_wrong)));
    env.node[1].fw.rx_drop_counters(cnt);
    foreach (cnt[k])
    if (k != "PASS_REQ" && k != "PASS_ACK" && k != "PASS_RAW" && k != "LOG_COUNT")
      n_rx_drop += cnt[k];
    void'(check(n_rx_drop == 0, $sformatf(
                "B's RX parser dropped %0d frames (the test's load must not overflow it)",
                n_rx_drop)));
  endtask
endclass
