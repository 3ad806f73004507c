// ctx_test_all_hit: lookups per cycle at all hits. Half the cache is installed (WAYS/2 qids
// per set, at least one), then all six clients issue READ and WRITE to those qids at credit 16
// with no idle cycle. Over the window from 100 cycles after the start until the first client
// runs out of requests, accepted requests per cycle are measured against the target of one
// lookup per cycle (specification, Context cache: one lookup per cycle), and no fill may occur.
class ctx_test_all_hit extends ctx_test;
  function new(ctx_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    int     pool    [$];
    int     per_set;
    longint rd0;
    real    lpc;
    bit     done;
    int     wr_pct;
    wr_pct  = plusarg_int("wr_pct", 40);
    per_set = (CTX_WAYS / 2 > 0) ? CTX_WAYS / 2 : 1;
    for (int s = 0; s < NSETS; s++) qids_in_set(s, per_set, pool);
    foreach (pool[i]) begin
      void'(env.ag[i%NUM_CLIENTS].push(`OMR_CTX_OP_INSTALL, pool[i], rng.line()));
    end
    env.wait_quiet();
    rd0 = env.dram.n_rd;
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      ctx_traffic t;
      t = new_traffic(pool);
      t.set_ops(100 - wr_pct, wr_pct, 0, 0, 0, 0);
      t.idle_pct       = 0;
      env.ag[c].tr     = t;
      env.ag[c].credit = 16;
    end
    env.sb.lat_hit.clear();
    env.set_random(n);
    env.wait_cycles(100);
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
    $display("MEASURE lookups_per_cycle value=%0.4f accepted=%0d cycles=%0d target=1.0 %s", lpc,
             env.meas_accepts, env.meas_cycles, "(all hits, six clients, credit 16)");
    env.sb.lat_hit.print("(all hits)");
    ctx_report::check(env.meas_cycles >= 200, $sformatf(
                      "measurement window of %0d cycles is too short", env.meas_cycles));
    ctx_report::check(env.meas_accepts >= env.meas_cycles, $sformatf(
                      "lookups per cycle at all hits %0.4f below the target 1.0", lpc));
    ctx_report::check(env.dram.n_rd == rd0, $sformatf(
                      "%0d fills during the all-hit phase", env.dram.n_rd - rd0));
  endtask
endclass
