// ctx_test_conflict_hit: misses parked on conflicting sets do not slow hits on other sets (a miss
// blocks only its own QP; one fill per set, a conflicting miss waits without blocking other sets).
// Clients seg, resp and retx (the hit clients) READ installed qids of half the sets (+hit_wr_pct=N
// WRITEs, default 0, so that the write-hit rate of ctx_test_hit_pattern does not enter this
// figure), each presenting a new request on (100 - +hit_idle)% of cycles (default 80% idle:
// together about 0.6 lookups per cycle offered, so the cache has room for the misses' own lookups).
// Clients cq, csr and dbg (the miss clients) READ cold qids of the other half of the sets,
// +conflict_sets=N sets (default a quarter of the sets, at least one) with many cold qids each, so
// most of their misses wait for their set's fill, at a credit of CTX_ROB / 8 each (at most 16: 16
// at enclosure-100g, 2 at boot-25g, so that their parked misses hold at most 3/8 of the reorder
// buffer); memory latency +mem_lat=N (default 200). Phase 1 measures the hit clients alone, phase 2
// the same traffic with the misses running. Their accepted lookups per cycle in phase 2 must not
// drop below phase 1 by more than 0.02 (the sampling margin of two windows of at least 4,000 cycles
// each). Printed: MEASURE ctx_conflict_hit_rate_{alone,with_misses}, with the fraction of the hit
// clients' presented cycles that were refused (arbitration among the hit clients included, so a
// figure, not a check) and the miss clients' rate.
class ctx_test_conflict_hit extends ctx_test;
  localparam int HIT_MASK = (1 << CL_SEG) | (1 << CL_RESP) | (1 << CL_RETX);
  localparam int MISS_MASK = (1 << CL_CQ) | (1 << CL_CSR) | (1 << CL_DBG);

  function new(ctx_env env, string name);
    super.new(env, name);
  endfunction

  // Measures the window until the first hit client runs out of requests.
  task measure(ctx_refuse_mon mon, int n_hit);
    bit done;
    for (int c = 0; c < NUM_CLIENTS; c++) if (HIT_MASK[c]) env.ag[c].random_left = n_hit;
    env.wait_cycles(50);
    mon.clear();
    env.meas_on = 1;
    done        = 0;
    while (!done) begin
      env.wait_cycles(1);
      for (int c = 0; c < NUM_CLIENTS; c++) if (HIT_MASK[c] && env.ag[c].random_left == 0) done = 1;
    end
    env.meas_on = 0;
  endtask

  function real hit_refused(ctx_refuse_mon mon);
    longint r = 0;
    longint p = 0;
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      if (HIT_MASK[c]) begin
        r += mon.n_refused[c];
        p += mon.n_refused[c] + mon.n_accepted[c];
      end
    end
    return (p == 0) ? 0.0 : real'(r) / real'(p);
  endfunction

  virtual task body();
    int            hot         [$];
    int            cold        [$];
    int            lat;
    int            n_conf;
    int            hit_idle;
    int            hit_wr;
    int            miss_credit;
    longint        cyc_alone;
    real           r_alone;
    real           r_miss;
    real           f_alone;
    real           f_miss;
    real           m_rate;
    longint        rd0;
    ctx_refuse_mon mon;
    lat         = plusarg_int("mem_lat", 200);
    hit_idle    = plusarg_int("hit_idle", 80);
    hit_wr      = plusarg_int("hit_wr_pct", 0);
    miss_credit = (CTX_ROB / 8 < 16) ? CTX_ROB / 8 : 16;
    if (miss_credit < 1) miss_credit = 1;
    n_conf = plusarg_int("conflict_sets", (NSETS / 4 > 0) ? NSETS / 4 : 1);
    // Hit qids: the even sets; conflicting cold qids: odd sets.
    for (int s = 0; s < NSETS; s += 2) qids_in_set(s, (CTX_WAYS / 2 > 0) ? CTX_WAYS / 2 : 1, hot);
    for (int k = 0; k < n_conf; k++) begin
      int s = (2 * k + 1) % NSETS;
      if (NSETS == 1) s = 0;
      qids_in_set(s, 4 * CTX_WAYS + 8, cold);
    end
    foreach (hot[i]) void'(env.ag[i%NUM_CLIENTS].push(`OMR_CTX_OP_INSTALL, hot[i], rng.line()));
    env.wait_quiet();
    env.dram.rd_lat_min    = lat;
    env.dram.rd_lat_max    = lat;
    env.dram.wr_lat_min    = lat;
    env.dram.wr_lat_max    = lat;
    env.dram.rd_ready_pct  = 100;
    env.dram.wr_ready_pct  = 100;
    env.dram.wrd_ready_pct = 100;
    env.dram.beat_gap_pct  = 0;
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      ctx_traffic t;
      if (HIT_MASK[c]) begin
        t = new_traffic(hot);
        t.set_ops(100 - hit_wr, hit_wr, 0, 0, 0, 0);
        t.idle_pct = hit_idle;
      end else begin
        t = new_traffic(cold);
        t.set_ops(100, 0, 0, 0, 0, 0);
        t.idle_pct = 0;
      end
      env.ag[c].tr     = t;
      env.ag[c].credit = HIT_MASK[c] ? 16 : miss_credit;
    end
    mon = new(env);
    fork
      mon.run();
    join_none
    // Phase 1: hits alone.
    measure(mon, n);
    env.wait_quiet();
    r_alone   = mon.rate(HIT_MASK);
    f_alone   = hit_refused(mon);
    cyc_alone = mon.n_cycles;
    ctx_report::check(cyc_alone >= 4000, $sformatf(
                      "phase 1 window of %0d cycles is too short", cyc_alone));
    // Phase 2: the same hit traffic while the miss clients keep their sets in conflict.
    rd0 = env.dram.n_rd;
    for (int c = 0; c < NUM_CLIENTS; c++) if (MISS_MASK[c]) env.ag[c].random_left = 100000;
    env.wait_cycles(2 * lat);
    measure(mon, n);
    r_miss = mon.rate(HIT_MASK);
    f_miss = hit_refused(mon);
    m_rate = mon.rate(MISS_MASK);
    for (int c = 0; c < NUM_CLIENTS; c++) if (MISS_MASK[c]) env.ag[c].random_left = 0;
    env.wait_quiet();
    $display("MEASURE ctx_conflict_hit_rate_alone value=%0.4f refused=%0.4f cycles=%0d", r_alone,
             f_alone, cyc_alone);
    $display("MEASURE ctx_conflict_hit_rate_with_misses value=%0.4f refused=%0.4f %s", r_miss,
             f_miss, $sformatf("cycles=%0d miss_client_rate=%0.4f fills=%0d conflict_sets=%0d %s",
                               mon.n_cycles, m_rate, env.dram.n_rd - rd0, n_conf,
                               $sformatf("cold_qids=%0d miss_credit=%0d", cold.size(),
                                         miss_credit)));
    ctx_report::check(mon.n_cycles >= 4000, $sformatf(
                      "phase 2 window of %0d cycles is too short", mon.n_cycles));
    ctx_report::check(env.dram.n_rd - rd0 > 0, "no fill during phase 2: no miss was exercised");
    ctx_report::check(r_miss >= r_alone - 0.02, $sformatf(
                      "hit clients' rate %0.4f with parked misses, %0.4f alone", r_miss, r_alone));
  endtask
endclass
