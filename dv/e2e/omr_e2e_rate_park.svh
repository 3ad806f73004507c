// omr_e2e_rate_park (+test=rate_park): the rate limiter's park and wake-up (Doorbell
// scheduler chapter, Rate-limiter wake-up; WQE parser and segmenter chapter, Token bucket wake
// tick), every transfer also checked by the scoreboard against the reference model. A few QPs
// on A, each with its own TOKEN_RATE R (bytes per tick) and TOKEN_DEPTH of two packets, send
// single-packet Writes of P bytes (P a multiple of every R). Each QP's bucket starts full, so
// its first two packets leave at once; from then on the bucket, refilled from the elapsed
// ticks, holds the next packet's P tokens exactly P / R ticks after the previous one, so with
// a wake-up at that tick every later packet of the QP leaves P / R ticks after the one before
// it, give or take the one tick by which a service may start after its wake tick (the next
// wake tick counts from that service's refill) and the path from the wake-up to the wire.
// The test checks, from the chapters' arithmetic, not from the design: every such gap of A's
// data frames of a QP lies in [(P/R - 1) * TICK - SLACK, (P/R + 1) * TICK + SLACK] core cycles
// (SLACK +slack_cycles, 300); the scheduler's NOTOK_COUNT (dispatches that found no tokens)
// stays 0 over the run; TPARK_COUNT (parks on tokens) is at least the waits the traffic
// needs (QP q's messages after its first two) and WAKE_COUNT (wake-ups that made a queue
// ready) equals TPARK_COUNT at the end (every park ended by its wake-up). One QP's wait is
// P / 2 ticks (+slow_rate, 2 bytes per tick), beyond the 63 ticks the 64-slot wheel of
// boot-25g covers, so there its wake-up fires early and is linked again without a dispatch.
// While the slow QP is parked, its last WQE is posted and its doorbell rung: the doorbell
// must not dispatch the parked queue (its gaps and NOTOK_COUNT show it).
// Plusargs: +msgs=N [6] Writes per QP (4 on the slow QP), +len=P [256], +tick=T [128] core
// cycles per timer tick, +slack_cycles=N [300].
class omr_e2e_rate_park extends omr_e2e_base;
  localparam bit [11:0] S_NOTOK = 12'h058;
  localparam bit [11:0] S_WAKE = 12'h05C;
  localparam bit [11:0] S_TPARK = 12'h060;

  int unsigned msgs;
  int unsigned len;
  int unsigned tick;
  int unsigned slack;
  int unsigned slow_rate;
  int unsigned rates     [$];

  function new(string name, omr_env env);
    super.new(name, env);
    msgs      = plusarg_int("msgs", 6);
    len       = plusarg_int("len", 256);
    tick      = plusarg_int("tick", 128);
    slack     = plusarg_int("slack_cycles", 300);
    slow_rate = plusarg_int("slow_rate", 2);
    rates     = '{128, 64, 32, 16};
    rates.push_back(slow_rate);
  endfunction

  virtual function void configure();
    super.configure();
    for (int i = 0; i < 2; i++) env.node[i].fw.tick = 32'(tick);
  endfunction

  task srd(bit [11:0] off, output bit [31:0] d);
    env.node[0].fw.rd(`OMR_RB_SCHED | 24'(off), d);
  endtask

  // One connection per rate, A's QP rate-limited (depth two packets), B's not; as connect()
  // otherwise (MTU 1024, B's QP numbers apart from A's).
  task connect_rated();
    omr_e2e_conn c;
    int unsigned qa;
    int unsigned qb;
    foreach (rates[i]) begin
      c       = new();
      c.index = conns.size();
      qa      = (3 + c.index) % omr_tb_cfg_pkg::NUM_QP;
      qb      = (qa + omr_tb_cfg_pkg::NUM_QP / 2 + 1) % omr_tb_cfg_pkg::NUM_QP;
      for (int s = 0; s < 2; s++) begin
        c.qp[s]           = new();
        c.qp[s].qid       = (s == 0) ? qa : qb;
        c.qp[s].mtu_code  = 3'(`OMR_MTU_1024);
        c.qp[s].pd        = pd;
        c.qp[s].sq_cqn    = 16'd0;
        c.qp[s].rq_cqn    = 16'd0;
        c.qp[s].udp_sport = 16'hC000 + 16'(c.qp[s].qid);
        c.qp[s].sq_log    = 5'(ring_log);
        c.qp[s].rq_log    = 5'(ring_log);
        c.qp[s].npsn0     = 24'(rng.range(0, 24'hFF_F000));
      end
      c.qp[0].token_rate  = 16'(rates[i]);
      c.qp[0].token_depth = 24'(2 * len);
      for (int s = 0; s < 2; s++) begin
        c.qp[s].rqpn  = 24'(c.qp[1-s].qid);
        c.qp[s].rmac  = env.node[1-s].fw.mac;
        c.qp[s].rip   = env.node[1-s].fw.ip;
        c.qp[s].epsn0 = c.qp[1-s].npsn0;
      end
      env.wd.set_note($sformatf("creating %s", c.name()));
      env.node[0].fw.create_qp(c.qp[0]);
      env.node[1].fw.create_qp(c.qp[1]);
      model.add_conn(0, c.qp[0], c.qp[1]);
      conns.push_back(c);
    end
  endtask

  virtual task body();
    omr_cq                  cq;
    omr_wqe                 w;
    omr_ref_msg             m;
    omr_frame               fl        [$];
    omr_pkt                 p;
    bit              [31:0] notok;
    bit              [31:0] wake;
    bit              [31:0] tpark;
    longint unsigned        t_q       [int unsigned][$];
    int unsigned            n_msgs    [$];
    int unsigned            waits = 0;
    foreach (rates[i]) begin
      if (rates[i] == 0 || len % rates[i] != 0) begin
        error($sformatf("+len=%0d is not a multiple of the rate %0d", len, rates[i]));
        return;
      end
    end
    info($sformatf(
         "rate park: %0d QPs on A at %0d to %0d bytes per tick, %0d-byte Writes, TICK %0d",
         rates.size(),
         rates[0],
         rates[rates.size()-1],
         len,
         tick
         ));
    setup_eq();
    make_cq(0, 0, 8, 1'b1, cq);
    make_cq(1, 0, 8, 1'b1, cq);
    connect_rated();
    make_regions(0, 1, 65536, 0, 0);
    make_regions(1, 0, 0, 1, 65536);
    env.enable();
    env.wait_core(200);
    // Every Write of each QP but the slow one's last, posted first; then one doorbell per QP,
    // back to back, so the QPs start together.
    foreach (conns[c]) begin
      n_msgs.push_back((rates[c] == slow_rate) ? 4 : msgs);
      if (n_msgs[c] < 3) n_msgs[c] = 3;
      waits += n_msgs[c] - 2;
      for (int unsigned n = 0; n < n_msgs[c] - ((rates[c] == slow_rate) ? 1 : 0); n++) begin
        w = write_wqe(conns[c], 0, 1'b0, len, 1, 1'b0);
        w.flags |= 8'(1 << `OMR_WQF_SIGNALED);
        post(conns[c], 0, w, 1'b0, m);
      end
    end
    foreach (conns[c]) ring(conns[c], 0);
    // The slow QP is parked on tokens a few ticks later, for its third packet (P / 2 ticks):
    // its last Write's doorbell then must not dispatch it.
    env.wait_core(3 * tick);
    foreach (conns[c]) begin
      if (rates[c] != slow_rate) continue;
      w = write_wqe(conns[c], 0, 1'b0, len, 1, 1'b0);
      w.flags |= 8'(1 << `OMR_WQF_SIGNALED);
      post(conns[c], 0, w, 1'b0, m);
      ring(conns[c], 0);
    end
    drain_traffic("rate-limited Writes");
    // A's data frames per QP, by B's QP number.
    drain(tx[0], fl);
    foreach (fl[i]) begin
      p = omr_wire::parse(fl[i].data);
      if (!p.is_transport || p.opcode >= 8'h11) continue;
      foreach (conns[c]) begin
        if (p.dqpn == 32'(conns[c].qp[1].qid)) t_q[c].push_back(fl[i].first_cycle);
      end
    end
    foreach (conns[c]) begin
      int unsigned     gap_t = len / rates[c];
      longint unsigned lo = (longint'(gap_t) - 64'd1) * longint'(tick);
      longint unsigned hi = (longint'(gap_t) + 64'd1) * longint'(tick) + longint'(slack);
      int unsigned     bad = 0;
      lo = (lo > longint'(slack)) ? lo - longint'(slack) : 64'd0;
      if (!check(
              t_q[c].size() == n_msgs[c],
              $sformatf(
                  "QP %0d (rate %0d): %0d data frames, %0d Writes posted",
                  conns[c].qp[0].qid,
                  rates[c],
                  t_q[c].size(),
                  n_msgs[c])
          ))
        continue;
      // The first two packets leave on the full bucket; each later one P / R ticks after the
      // one before.
      for (int k = 2; k < t_q[c].size(); k++) begin
        longint unsigned g = t_q[c][k] - t_q[c][k-1];
        if (g < lo || g > hi) begin
          bad++;
          error($sformatf(
                {
                  "QP %0d (rate %0d): frame %0d left %0d cycles after frame %0d, ",
                  "expected %0d to %0d (%0d ticks of %0d)"
                },
                conns[c].qp[0].qid,
                rates[c],
                k,
                g,
                k - 1,
                lo,
                hi,
                gap_t,
                tick
                ));
        end
      end
      if (t_q[c].size() > 2)
        info($sformatf(
             "QP %0d (rate %0d bytes per tick): mean gap %0.1f cycles over %0d waits, %0d expected",
             conns[c].qp[0].qid,
             rates[c],
             real'(t_q[c][t_q[c].size()-1] - t_q[c][1]) / real'(t_q[c].size() - 2),
             t_q[c].size() - 2,
             gap_t * tick
             ));
      void'(check(bad == 0, $sformatf("QP %0d: every gap at its wake tick", conns[c].qp[0].qid)));
    end
    srd(S_NOTOK, notok);
    srd(S_WAKE, wake);
    srd(S_TPARK, tpark);
    info($sformatf("scheduler: NOTOK_COUNT %0d, WAKE_COUNT %0d, TPARK_COUNT %0d", notok, wake, tpark
         ));
    void'(check(
        notok == 0, $sformatf("NOTOK_COUNT %0d: a queue without tokens was dispatched", notok)
    ));
    void'(check(
        tpark >= waits, $sformatf("TPARK_COUNT %0d, at least %0d parks expected", tpark, waits)
    ));
    void'(check(
        wake == tpark,
        $sformatf(
            "WAKE_COUNT %0d against TPARK_COUNT %0d: every park ends with its wake-up", wake, tpark)
    ));
    finish_e2e();
  endtask
endclass
