// omr_e2e_rate_8: the token-bucket rate limiter at eight rates (+test=rate_8). The
// architecture's figure: 64 QPs rate-limited to eight different rates, each QP's rate within 2%
// of its setting over the steady state, with no busy retry (a queue out of tokens is parked and
// woken by the timer wheel at the tick its bucket holds the next packet's tokens).
// +qps connections (64), MTU 256; connection i's requester QP on A gets TOKEN_RATE = base x
// M[i mod 8] bytes per timer tick, M = {2, 3, 4, 6, 8, 10, 12, 16}, and TOKEN_DEPTH 256 (two
// packets; *DRAM structures*, QP context), set before the QP is created. TICK is +tick core
// cycles (100; Register map, TICK); base (+base, default: the port's bytes per tick x 0.4 /
// (8 x 61), at least 1) makes the 64 QPs together ask for 40% of the port in payload. Each
// requester keeps its SQ fed with one-packet Writes of 128 bytes (the segmenter asks for an ACK
// on every message's last packet, so four outstanding keep the fastest queue busy). The rate of
// a QP is the payload bytes charged to its bucket (*WQE parser and segmenter*, Checks before
// every packet): TOKEN_RATE / TICK bytes per core_clk cycle.
// Measured from the bench's view of A's TX port (the MAC model's frames and their first-beat
// cycles, not counters of the design), over the window [t0, t0 + span], t0 = +warm cycles
// (5,000) after the first doorbell, span +span (30,000): for each QP its data frames in the
// window, and the least-squares slope of the payload bytes sent before each frame against the
// frame's cycle. Checked: each QP has at least 6 frames in the window and its rate is within 2%
// of its setting (MEASURE rate8_worst_error_pct_<config> prints the worst).
// Retries, through A's scheduler events (*Doorbell scheduler* chapter, Events: bit 9 report no
// tokens, bit 13 queue parked, bits 2..5 dispatches) on the observability counters, cleared by a
// snapshot at t0 and read by a snapshot at the window's end: a queue woken at the tick its
// bucket holds the next packet's tokens sends at least one packet in that service, and the
// scheduler's burst (16 packets) is above what a bucket of two packets can send, so every
// service that ends on an empty bucket has sent a packet: the no-tokens reports in the window
// must not exceed the data frames A sent in it. A busy retry (a service of a queue without
// tokens, which sends nothing and reports no tokens again) breaks the bound.
// Plusargs: +qps=N [64], +tick=N [100], +base=N, +warm=N [5000], +span=N [30000].
class omr_e2e_rate_8 extends omr_e2e_base;
  localparam int unsigned LEN = 128;
  localparam int unsigned DEPTH = 256;
  localparam int unsigned NR = 8;
  localparam int unsigned MUL[NR] = '{2, 3, 4, 6, 8, 10, 12, 16};
  localparam int unsigned MUL_SUM = 61;
  localparam int unsigned EV_DISPATCH0 = 16 * `OMR_EVU_SCHED + 2;
  localparam int unsigned EV_NO_TOKENS = 16 * `OMR_EVU_SCHED + 9;
  localparam int unsigned EV_PARKED = 16 * `OMR_EVU_SCHED + 13;
  int unsigned     n_qps;
  int unsigned     tick;
  int unsigned     base;
  int unsigned     warm;
  int unsigned     span;
  bit              feeding;
  longint unsigned t0;
  longint unsigned t1;

  function new(string name, omr_env env);
    int unsigned port_per_tick;
    super.new(name, env);
    n_qps = plusarg_int("qps", 64);
    if (n_qps < NR) n_qps = NR;
    if (n_qps > omr_tb_cfg_pkg::NUM_QP) n_qps = omr_tb_cfg_pkg::NUM_QP;
    tick = plusarg_int("tick", 100);
    if (tick < 1) tick = 1;
    // Port bytes per tick: LINK_GBPS x 1e9 / 8 bytes per second over 400 MHz, x TICK cycles.
    port_per_tick = int'(longint'(omr_tb_cfg_pkg::LINK_GBPS) * 1_000_000_000 / 8 *
                         longint'(tick) / 400_000_000);
    base = plusarg_int("base", port_per_tick * 2 / 5 / (NR * MUL_SUM));
    if (base < 1) base = 1;
    warm            = plusarg_int("warm", 5_000);
    span            = plusarg_int("span", 30_000);
    // The feeders post until the window's end; the rest drains at the queues' rates.
    max_outstanding = 4;
  endfunction

  virtual function void configure();
    super.configure();
    for (int i = 0; i < 2; i++) env.node[i].fw.tick = 32'(tick);
  endfunction

  function int unsigned rate_of(int unsigned c);
    return base * MUL[c%NR];
  endfunction

  // A's QP of each connection gets its rate before connect() creates it.
  virtual function void shape_qps(omr_e2e_conn c);
    c.qp[0].token_rate  = 16'(rate_of(c.index));
    c.qp[0].token_depth = 24'(DEPTH);
  endfunction

  virtual task body();
    omr_cq           cq;
    longint unsigned ctr[8];
    info($sformatf(
         "rate limiter: %0d QPs at eight rates (base %0d bytes per tick, TICK %0d)",
         n_qps,
         base,
         tick
         ));
    setup_eq();
    for (int i = 0; i < 2; i++) begin
      make_cq(i, 0, 10, 1'b1, cq);
      make_cq(i, 1, 10, 1'b1, cq);
    end
    connect(n_qps, int'(`OMR_MTU_256), 1'b0, 0, 1);
    make_regions(0, 2, 65536, 2, 1 << 20);
    make_regions(1, 2, 65536, 4, 1 << 20);
    // Counters 0..5 of A: no-tokens reports, parks, dispatches of classes 0..3.
    env.node[0].fw.ctr_select(0, EV_NO_TOKENS);
    env.node[0].fw.ctr_select(1, EV_PARKED);
    for (int k = 0; k < 4; k++) env.node[0].fw.ctr_select(2 + k, EV_DISPATCH0 + k);
    env.wd.set_note("enabling");
    env.enable();
    feeding = 1'b1;
    fork
      begin
        foreach (conns[c]) begin
          automatic omr_e2e_conn cc = conns[c];
          fork
            feeder(cc);
          join_none
        end
        wait fork;
      end
      begin
        env.wait_core(warm);
        t0 = env.core.cycle;
        env.node[0].fw.ctr_snapshot();
        env.wd.set_note("rate window");
        env.wait_core(span);
        t1 = env.core.cycle;
        env.node[0].fw.ctr_snapshot();
        feeding = 1'b0;
      end
    join
    for (int k = 0; k < 6; k++) env.node[0].fw.ctr_read(k, ctr[k]);
    drain_traffic("rate limiter");
    check_rates(ctr);
    finish_e2e();
  endtask

  // Writes of LEN bytes, posted as fast as the flow control lets, while feeding.
  task feeder(omr_e2e_conn c);
    omr_wqe     w;
    omr_ref_msg m;
    while (feeding && !stall_seen) begin
      w = write_wqe(c, 0, 1'b0, LEN, 1, 1'b0);
      post(c, 0, w, 1'b0, m);
      ring(c, 0);
    end
  endtask

  function void check_rates(longint unsigned ctr[8]);
    omr_frame        fa          [$];
    omr_pkt          p;
    // Per queue of B: the frames' cycles and the payload bytes sent before each.
    real             xs          [int unsigned] [$];
    real             ys          [int unsigned] [$];
    real             cum         [int unsigned];
    longint unsigned n_win = 0;
    real             worst = 0.0;
    longint unsigned n_disp;
    drain(tx[0], fa);
    foreach (fa[i]) begin
      int unsigned q;
      if (fa[i].first_cycle < t0 || fa[i].first_cycle > t1) continue;
      p = omr_wire::parse(fa[i].data);
      if (!p.is_transport || p.opcode == `OMR_OPC_ACK) continue;
      q = p.dqpn;
      n_win++;
      if (!cum.exists(q)) cum[q] = 0.0;
      xs[q].push_back(real'(fa[i].first_cycle - t0));
      ys[q].push_back(cum[q]);
      cum[q] += real'(p.payload.size());
    end
    foreach (conns[c]) begin
      int unsigned qb = conns[c].qp[1].qid;
      real         set_r = real'(rate_of(c)) / real'(tick);
      real         got_r;
      real         err;
      real         mx = 0.0;
      real         my = 0.0;
      real         sxx = 0.0;
      real         sxy = 0.0;
      int unsigned nf = xs.exists(qb) ? xs[qb].size() : 0;
      if (nf < 6) begin
        void'(check(
            1'b0,
            $sformatf(
                "%s: %0d data frames in the window, at least 6 needed for a rate",
                conns[c].name(),
                nf)
        ));
        continue;
      end
      foreach (xs[qb][k]) begin
        mx += xs[qb][k];
        my += ys[qb][k];
      end
      mx /= real'(nf);
      my /= real'(nf);
      foreach (xs[qb][k]) begin
        sxx += (xs[qb][k] - mx) * (xs[qb][k] - mx);
        sxy += (xs[qb][k] - mx) * (ys[qb][k] - my);
      end
      got_r = sxy / sxx;
      err   = (got_r - set_r) / set_r * 100.0;
      if ((err < 0 ? -err : err) > worst) worst = (err < 0 ? -err : err);
      info($sformatf(
           "%s: TOKEN_RATE %0d bytes per tick, set %.5f, measured %.5f bytes per cycle (%.2f%%, %0d frames)",
           conns[c].name(),
           rate_of(
               c
           ),
           set_r,
           got_r,
           err,
           nf
           ));
      void'(check(
          (err < 0 ? -err : err) <= 2.0,
          $sformatf(
              "%s: rate %.5f bytes per cycle, %.2f%% from its setting %.5f (within 2%%)",
              conns[c].name(),
              got_r,
              err,
              set_r)
      ));
    end
    $display("MEASURE rate8_worst_error_pct_%s %.2f", omr_tb_cfg_pkg::CFG_NAME, worst);
    n_disp = ctr[2] + ctr[3] + ctr[4] + ctr[5];
    info($sformatf(
         {
           "A's scheduler in the window of %0d cycles: %0d dispatches, %0d no-tokens reports, ",
           "%0d parks; %0d data frames sent"
         },
         t1 - t0,
         n_disp,
         ctr[0],
         ctr[1],
         n_win
         ));
    $display("MEASURE rate8_no_tokens_per_frame_%s %.3f", omr_tb_cfg_pkg::CFG_NAME,
             real'(ctr[0]) / real'(n_win == 0 ? 1 : n_win));
    void'(check(
        n_win != 0 && ctr[0] <= n_win,
        $sformatf(
            {
              "busy retry: %0d no-tokens reports against %0d data frames in the window ",
              "(a service of a queue without tokens sends nothing)"
            },
            ctr[0],
            n_win)
    ));
  endfunction
endclass
