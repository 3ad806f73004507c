// ctx_test_random: random traffic on all six clients. Plusargs: +qids=N pool size (default
// four times the cache entries: evictions and set conflicts), +hot=P share of requests to the
// hot eighth of the pool, +mem_lat_max=N read and write latency bound, +rd_err_pm=N and
// +wr_err_pm=N error injection per mille, +bp=P percent of cycles each DMA ready is high.
class ctx_test_random extends ctx_test;
  function new(ctx_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    int pool[$];
    int nq;
    int lat;
    int bp;
    nq = plusarg_int("qids", 4 * CTX_ENTRIES);
    random_qids(nq, pool);
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      ctx_traffic t;
      t                = new_traffic(pool);
      t.hot_n          = (pool.size() + 7) / 8;
      t.hot_pct        = plusarg_int("hot", 50);
      t.idle_pct       = rng.range(0, 40);
      env.ag[c].tr     = t;
      env.ag[c].credit = rng.range(4, 16);
    end
    lat                    = plusarg_int("mem_lat_max", 300);
    bp                     = plusarg_int("bp", 75);
    env.dram.rd_lat_max    = lat;
    env.dram.wr_lat_max    = lat;
    env.dram.rd_ready_pct  = bp;
    env.dram.wr_ready_pct  = bp;
    env.dram.wrd_ready_pct = bp;
    env.dram.rd_err_pm     = plusarg_int("rd_err_pm", 0);
    env.dram.wr_err_pm     = plusarg_int("wr_err_pm", 0);
    $display("random: %0d qids, credits %0d %0d %0d %0d %0d %0d, memory latency 0..%0d", nq,
             env.ag[0].credit, env.ag[1].credit, env.ag[2].credit, env.ag[3].credit,
             env.ag[4].credit, env.ag[5].credit, lat);
    env.set_random(n);
    env.wait_quiet();
  endtask
endclass
