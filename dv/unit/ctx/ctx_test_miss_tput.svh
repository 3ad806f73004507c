// ctx_test_miss_tput: accepted requests per cycle when the qids outnumber the entries: READ and
// WRITE over 2 x CTX_ENTRIES qids (1,024 at enclosure-100g, as in the requirements' throughput
// target at the top level), all six clients at credit 16 with no idle cycle, memory latency fixed
// at +mem_lat=N (default 200), DMA always ready. Printed as MEASURE lookups_per_cycle_misses with
// the fills in the window; the specification sets no unit-level target for it, so only the
// generic checks decide the test. The six clients hold at most 96 requests, so the figure is at
// most 96 divided by the mean response latency (Little's law): it measures the cache under the
// clients' credit, not the cache's own limit.
class ctx_test_miss_tput extends ctx_test;
  function new(ctx_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    int     pool [$];
    int     lat;
    bit     done;
    longint rd0;
    longint acc0;
    real    lpc;
    lat = plusarg_int("mem_lat", 200);
    random_qids(2 * CTX_ENTRIES, pool);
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
    env.set_random(n);
    // Warm up: the first pass over the pool fills the cache.
    env.wait_cycles(4 * lat + 2 * CTX_ENTRIES);
    rd0              = env.dram.n_rd;
    acc0             = env.sb.n_acc;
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
    $display("MEASURE lookups_per_cycle_misses value=%0.4f accepted=%0d cycles=%0d %s", lpc,
             env.meas_accepts, env.meas_cycles,
             $sformatf("fills=%0d qids=%0d mem_latency=%0d client_credit_total=%0d",
                       env.dram.n_rd - rd0, pool.size(), lat, 16 * NUM_CLIENTS));
    ctx_report::check(env.meas_cycles >= 200, $sformatf(
                      "measurement window of %0d cycles is too short", env.meas_cycles));
  endtask
endclass
