// ctx_test_q1024: many queues over the cache at a 200-cycle memory. READ and WRITE (60/40) over
// +qids=N random qids (default 1,024 at enclosure-100g, the requirements' 1,024 QPs against 512
// entries; 2 x CTX_ENTRIES at boot-25g), all six clients at credit 16 with no idle cycle, memory
// read and write latency fixed at +mem_lat=N (default 200), DMA always ready. After a warm-up
// pass, over the window until the first client runs out of requests it prints the accepted
// lookups per cycle (MEASURE ctx_q1024_lookups_per_cycle) and the fraction of cycles in which
// some client presents a request the cache refuses (MEASURE ctx_q1024_refused_fraction). The
// specification sets no unit-level figure for this load (the requirement is the top-level
// throughput within 10% of all hits), so the figures are printed, and the test's checks are the
// bench's generic ones: every response's data and order against the model, DRAM against the
// model after the final flush, and a window of at least 1,000 cycles.
class ctx_test_q1024 extends ctx_test;
  function new(ctx_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    int            pool [$];
    int            lat;
    int            nq;
    bit            done;
    real           lpc;
    ctx_refuse_mon mon;
    lat = plusarg_int("mem_lat", 200);
    nq  = plusarg_int("qids", (CTX_ENTRIES >= 512) ? 1024 : 2 * CTX_ENTRIES);
    random_qids(nq, pool);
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
      t = new_traffic(pool);
      t.set_ops(60, 40, 0, 0, 0, 0);
      t.idle_pct       = 0;
      env.ag[c].tr     = t;
      env.ag[c].credit = 16;
    end
    mon = new(env);
    fork
      mon.run();
    join_none
    env.set_random(n);
    env.wait_cycles(4 * lat + 2 * nq);
    mon.clear();
    env.meas_cycles  = 0;
    env.meas_accepts = 0;
    env.meas_on      = 1;
    done             = 0;
    while (!done) begin
      env.wait_cycles(1);
      for (int c = 0; c < NUM_CLIENTS; c++) if (env.ag[c].random_left == 0) done = 1;
    end
    env.meas_on = 0;
    env.wait_quiet();
    lpc = (env.meas_cycles == 0) ? 0.0 : real'(env.meas_accepts) / real'(env.meas_cycles);
    $display("MEASURE ctx_q1024_lookups_per_cycle value=%0.4f accepted=%0d cycles=%0d %s", lpc,
             env.meas_accepts, env.meas_cycles, $sformatf("qids=%0d entries=%0d mem_latency=%0d",
                                                          nq, CTX_ENTRIES, lat));
    $display("MEASURE ctx_q1024_refused_fraction value=%0.4f refused_cycles=%0d cycles=%0d",
             mon.any_fraction(), mon.n_any_refused, mon.n_cycles);
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      $display("  client %s: accepted %0d, refused cycles %0d", client_name(c), mon.n_accepted[c],
               mon.n_refused[c]);
    end
    ctx_report::check(env.meas_cycles >= 1000, $sformatf(
                      "measurement window of %0d cycles is too short", env.meas_cycles));
  endtask
endclass
