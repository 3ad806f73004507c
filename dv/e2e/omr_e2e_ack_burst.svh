// omr_e2e_ack_burst: the sustained rate of A's ACK path (+test=ack_burst; Requester
// retransmission, Latency and throughput: "about one such ACK per two cycles", an ACK that
// retires one record; requirements, Targets: no ACK dropped while ACKs arrive at no more than
// the block's own 64-byte frame rate). ACKs reach A faster than its own frames only if the
// peer sends them faster, so a link gate holds B's ACKs and releases them together: A's MAC
// model then drives them back to back into A's RX port.
// Traffic: +qps=N [256] measured connections, +writes=N [3] one-packet 64-byte signaled
// Writes each (all held at once: their records must fit the requester's WIN_DEPTH record
// slots beside the idle group's), all WQEs in DRAM, one SQ doorbell per connection, scheduler
// burst +burst=N [1] (one packet per service: A sends, and B acknowledges, the queues in
// turn, so the held ACKs alternate between queues), TIMEOUT +timeout=N [500] ticks of
// +tick=N [64] core_clk cycles (longer than the hold); 20-cycle memory; both MAC directions
// always ready. Every ACK B sends to A is held until B has acknowledged every measured
// message (one ACK per message: ACK_EVERY 0). With +idle_qps=N [0] > 0, N more connections
// of +idle_writes=N [8] Writes each (burst +idle_burst=N [8], TIMEOUT +idle_timeout=N [100]
// ticks) then run with their ACKs passing; each goes idle, and the ACK of its last message
// re-arms its timer (Retransmit timer, ACK and NAK), so its expiries arrive TIMEOUT later.
// The held ACKs are released once every idle message has completed, while those expiries
// arrive. A's RX port drives the released frames with +rx_gap=N [0] idle mac_clk cycles
// between them (0: the MAC interface's rate; 1: as many mac_clk cycles per ACK as A's own
// 64-byte Write frames take on its TX port, the block's own frame rate).
// Measured, from omr_tb_ack_path_probe, over the burst (the cycles from the first ACK
// descriptor A's requester took after the release to the last one it took by 2,000 cycles
// after the last released frame entered A), printed as
//   MEASURE ack_path_<rate>[_exp]_<what>_<config>, <rate> mac or frame (+rx_gap 0 or more),
//   _exp with the idle group; <what>: offered_per_cycle (released ACK frames driven into A's
//   RX port per cycle), acks_per_cycle (ACK descriptors taken by the requester),
//   processed_per_cycle (its event 0, ACK processed), expiries_per_cycle (retransmit
//   expiries it took from its wheel), events_per_cycle (ACKs and expiries together),
//   waiting_pct (cycles with an ACK descriptor offered and not taken), rx_drops
// with the unit-boundary channel counts over the burst (UNIT_RATE). Checks, beside the
// scoreboard's (every CQE, every byte): B acknowledged every measured message while the gate
// held its ACKs; every released ACK was taken by A's requester or dropped by A's RX parser;
// expiries arrived during the burst with the idle group and none without it (else the figure
// would not be what its name says); and, when the released ACKs arrive at no more than A's
// own frame rate (the offered cycles per ACK, within 0.5%, at least the mac_clk cycles of one
// of A's 64-byte Write frames, one beat per cycle, as A sends them with the MAC always
// ready), no frame dropped by A's RX parser (its DROP_r registers by reason) and no
// retransmit timeout at A.
class omr_e2e_ack_burst extends omr_e2e_perf_rate;
  localparam int BUS_BYTES = omr_tb_cfg_pkg::KEEP_W;
  int unsigned n_meas;
  int unsigned n_idle;
  int unsigned per;
  int unsigned idle_per;
  int unsigned rx_gap;

  function new(string name, omr_env env);
    super.new(name, env);
    n_meas   = plusarg_int("qps", 256);
    n_idle   = plusarg_int("idle_qps", 0);
    per      = plusarg_int("writes", 3);
    idle_per = plusarg_int("idle_writes", 8);
    rx_gap   = plusarg_int("rx_gap", 0);
    if (n_meas + n_idle > omr_tb_cfg_pkg::NUM_QP) n_meas = omr_tb_cfg_pkg::NUM_QP - n_idle;
  endfunction

  virtual function void configure();
    super.configure();
    for (int i = 0; i < 2; i++) env.node[i].fw.tick = 32'(plusarg_int("tick", 64));
    env.node[0].mac.rx_gap_cycles = rx_gap;
    qpn_first                     = plusarg_int("qpn0", 1);
  endfunction

  // Measured connections first (index below n_meas), then the idle group.
  virtual function void shape_qps(omr_e2e_conn c);
    bit idle = c.index >= int'(n_meas);
    for (int s = 0; s < 2; s++) begin
      c.qp[s].timeout = 16'(idle ? plusarg_int("idle_timeout", 100) : plusarg_int("timeout", 500));
    end
  endfunction

  virtual task body();
    omr_cq           cq;
    omr_wqe          w;
    omr_ref_msg      m;
    omr_frame        fr                             [$];
    omr_frame        fin                            [$];
    omr_frame        rel                            [$];
    omr_pkt          p;
    int unsigned     cnt                            [string];
    string           reasons                        [$];
    string           tag;
    int              g;
    int unsigned     n_rel;
    int unsigned     n_drop_reg = 0;
    int unsigned     waited = 0;
    longint unsigned t_rel;
    longint unsigned o1;
    longint unsigned a0;
    longint unsigned a1;
    longint unsigned p0;
    longint unsigned p1;
    longint unsigned span;
    int unsigned     n_ack;
    int unsigned     n_done;
    int unsigned     n_exp;
    int unsigned     n_wait;
    int unsigned     n_drop;
    int unsigned     n_tmo;
    real             cpa_off;
    real             cpf_own = 0.0;
    bit              at_frame_rate;
    info($sformatf({"ACK burst: %0d connections x %0d one-packet Writes held, %0d idle ",
                    "connections x %0d, +rx_gap=%0d"}, n_meas, per, n_idle, idle_per, rx_gap));
    push_pct        = 0;
    max_outstanding = per > idle_per ? per : idle_per;
    setup_eq();
    for (int i = 0; i < 2; i++) begin
      make_cq(i, 0, 12, 1'b1, cq);
      make_cq(i, 1, 12, 1'b1, cq);
    end
    env.node[0].fw.sched_burst = plusarg_int("burst", 1);
    connect(n_meas, int'(`OMR_MTU_1024), 1'b0, 0, 1);
    env.node[0].fw.sched_burst = plusarg_int("idle_burst", 8);
    connect(n_idle, int'(`OMR_MTU_1024), 1'b0, 0, 1);
    for (int i = 0; i < 2; i++) begin
      make_regions(i, 1, 65536, 1, (n_meas * per + n_idle * idle_per) * 160 + 65536);
    end
    env.enable();
    foreach (conns[c]) begin
      for (int unsigned k = 0; k < (c < int'(n_meas) ? per : idle_per); k++) begin
        w       = write_wqe(conns[c], 0, 1'b0, 64, 1, 1'b0);
        w.flags = 8'(1 << `OMR_WQF_SIGNALED);
        post(conns[c], 0, w, 1'b0, m);
      end
    end
    // Measured queues: every ACK to A held until B has acknowledged each message.
    g = env.link.add_gate(1, -1, omr_link_model::DROP_ACK);
    env.wd.set_note("measured doorbells, ACKs held");
    for (int c = 0; c < int'(n_meas); c++) ring(conns[c], 0);
    while (env.link.gate_held(g) < n_meas * per && waited < drain_cycles &&
           !sb.stalled(stall_cycles)) begin
      @(posedge env.core.clk);
      waited++;
    end
    n_rel = env.link.gate_held(g);
    void'(check(n_rel == n_meas * per, $sformatf(
                "the gate holds %0d ACKs of B after %0d cycles, %0d (one per message) expected",
                n_rel, waited, n_meas * per)));
    env.link.end_drop(g);
    // Idle group: its ACKs pass; the held ACKs wait until all its messages have completed.
    env.wd.set_note("idle group");
    for (int c = int'(n_meas); c < conns.size(); c++) ring(conns[c], 0);
    for (int c = int'(n_meas); c < conns.size(); c++) wait_conn_idle(conns[c], 0, "idle group");
    env.wd.set_note("releasing the held ACKs");
    t_rel = env.core.cycle;
    env.link.release_gate(g);
    info($sformatf("%0d held ACKs released at cycle %0d", n_rel, t_rel));
    drain_traffic("ACK burst");
    finish_e2e();
    // The released frames as A's RX port drove them, and A's own data frames.
    drain(rx[0], fin);
    foreach (fin[i]) begin
      p = omr_wire::parse(fin[i].data);
      if (fin[i].first_cycle >= t_rel && p.is_transport && p.opcode == `OMR_OPC_ACK &&
          rel.size() < int'(n_rel))
        rel.push_back(fin[i]);
    end
    // A's own frame rate: one 64-byte Write frame per its beats on the MAC interface, at one
    // beat per mac_clk cycle (the rate A sends at with the MAC always ready).
    drain_data_frames(0, fr);
    if (fr.size() != 0) begin
      cpf_own = real'((fr[0].data.size() + BUS_BYTES - 1) / BUS_BYTES) *
          real'(omr_tb_cfg_pkg::MAC_PERIOD_PS) / real'(omr_tb_cfg_pkg::CORE_PERIOD_PS);
    end
    if (!check(rel.size() == int'(n_rel) && n_rel > 1 && cpf_own > 0.0, $sformatf(
               "%0d released ACK frames driven into A (%0d held), %0d data frames from A",
               rel.size(), n_rel, fr.size())))
      return;
    o1      = rel[rel.size()-1].last_cycle;
    cpa_off = real'(o1 - rel[0].last_cycle) / real'(rel.size() - 1);
    a0      = omr_ack_path_data::first_from(omr_ack_path_data::ack_take, t_rel);
    a1      = a0;
    foreach (omr_ack_path_data::ack_take[i]) begin
      if (omr_ack_path_data::ack_take[i] > o1 + 2000) break;
      a1 = omr_ack_path_data::ack_take[i];
    end
    p0 = omr_ack_path_data::first_from(omr_ack_path_data::ack_done, t_rel);
    p1 = p0;
    foreach (omr_ack_path_data::ack_done[i]) begin
      if (omr_ack_path_data::ack_done[i] > o1 + 2000) break;
      p1 = omr_ack_path_data::ack_done[i];
    end
    if (!check(a1 > a0 && p1 > p0, $sformatf(
               "ACK descriptors taken after the release (%0d to %0d) and processed (%0d to %0d)",
               a0, a1, p0, p1)))
      return;
    span   = a1 - a0 + 1;
    n_ack  = omr_ack_path_data::count(omr_ack_path_data::ack_take, a0, a1);
    n_done = omr_ack_path_data::count(omr_ack_path_data::ack_done, p0, p1);
    n_exp  = omr_ack_path_data::count(omr_ack_path_data::exp_take, a0, a1);
    n_wait = omr_ack_path_data::count(omr_ack_path_data::ack_wait, a0, a1);
    n_drop = omr_ack_path_data::count(omr_ack_path_data::rx_drop, t_rel, o1 + 2000);
    n_tmo  = omr_ack_path_data::timeout.size();
    tag    = "ack_path_";
    if (rx_gap == 0) tag = {tag, "mac"};
    else tag = {tag, "frame"};
    if (n_idle > 0) tag = {tag, "_exp"};
    $display("MEASURE %s_offered_per_cycle_%s %0.4f (one per %0.3f core cycles)", tag,
             omr_tb_cfg_pkg::CFG_NAME, 1.0 / cpa_off, cpa_off);
    $display("MEASURE %s_acks_per_cycle_%s %0.4f (%0d ACK descriptors in %0d cycles)", tag,
             omr_tb_cfg_pkg::CFG_NAME, real'(n_ack - 1) / real'(a1 - a0), n_ack, span);
    $display("MEASURE %s_processed_per_cycle_%s %0.4f (%0d ACKs processed in cycles %0d to %0d)",
             tag, omr_tb_cfg_pkg::CFG_NAME, real'(n_done - 1) / real'(p1 - p0), n_done, p0, p1);
    $display("MEASURE %s_expiries_per_cycle_%s %0.4f (%0d retransmit expiries taken)", tag,
             omr_tb_cfg_pkg::CFG_NAME, real'(n_exp) / real'(span), n_exp);
    $display("MEASURE %s_events_per_cycle_%s %0.4f (ACKs and expiries)", tag,
             omr_tb_cfg_pkg::CFG_NAME, real'(n_ack + n_exp) / real'(span));
    $display("MEASURE %s_waiting_pct_%s %0.1f (%0d cycles with an ACK descriptor waiting)", tag,
             omr_tb_cfg_pkg::CFG_NAME, 100.0 * real'(n_wait) / real'(span), n_wait);
    $display("MEASURE %s_rx_drops_%s %0d (the first at cycle %0d, the last at %0d)", tag,
             omr_tb_cfg_pkg::CFG_NAME, n_drop,
             omr_ack_path_data::first_from(omr_ack_path_data::rx_drop, t_rel),
             omr_ack_path_data::last(omr_ack_path_data::rx_drop));
    info($sformatf("A's retransmit timeouts in the run: %0d", n_tmo));
    info($sformatf({"A's own frame rate: one %0d-byte Write frame per %0.3f core cycles; ",
                    "released ACKs of %0d bytes: one per %0.3f"}, fr[0].data.size(), cpf_own,
                   rel[0].data.size(), cpa_off));
    print_unit_rate(a0, a1);
    // Every released ACK reached A's requester or was dropped by A's RX parser.
    void'(check(n_ack + n_drop == n_rel, $sformatf(
                "of %0d released ACKs, %0d taken by A's requester and %0d dropped by its RX parser",
                n_rel, n_ack, n_drop)));
    if (n_idle > 0) begin
      void'(check(n_exp > 0, $sformatf(
                  "retransmit expiries of the idle group arrived during the burst: %0d", n_exp)));
    end else begin
      void'(check(n_exp == 0, $sformatf(
                  "no retransmit expiry arrived during the burst: %0d", n_exp)));
    end
    at_frame_rate = cpa_off >= 0.995 * cpf_own;
    if (!at_frame_rate) begin
      info("the released ACKs arrive above A's own frame rate: no bound applies (figures only)");
      return;
    end
    info("the released ACKs arrive at no more than A's own frame rate: no drop, no timeout");
    env.node[0].fw.rx_drop_counters(cnt);
    omr_fw_agent::drop_reasons(reasons);
    foreach (reasons[i]) begin
      void'(check(cnt[reasons[i]] == 0, $sformatf(
                  "A's RX parser dropped %0d frames as %s (DROP_%0d), none expected",
                  cnt[reasons[i]], reasons[i], i + 1)));
      n_drop_reg += cnt[reasons[i]];
    end
    void'(check(n_drop == 0 && n_drop_reg == 0, $sformatf(
                "ACKs at no more than A's own frame rate: %0d dropped in the burst, none expected",
                n_drop)));
    void'(check(omr_retx_probe_data::a_timeouts == 0, $sformatf(
                "A's requester had %0d retransmit timeouts, none expected",
                omr_retx_probe_data::a_timeouts)));
  endtask
endclass
