// ctx_test_fill_err: fill errors. A quarter of a small pool is poisoned (every read of those
// qids returns an error) and every 17th other read fails too, with long read latency so that
// several requests merge on one failing fill. Then the poison is lifted and traffic goes on:
// the lines must be refilled. Checks (scoreboard): rsp_err only where a failed fill could
// serve the request, no error-free answer after a failed fill without a new fill, every failed
// fill answers at least one request with rsp_err, and one OMR_ERR_CTX_FILL report per failed
// fill with its qid.
class ctx_test_fill_err extends ctx_test;
  function new(ctx_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    int pool[$];
    env.cov.require("rsp_err_fill");
    env.cov.require("rsp_err_merged");
    env.cov.require("refill_after_fill_error");
    env.cov.require("err_report_fill");
    random_qids(CTX_ENTRIES, pool);
    for (int i = 0; i < pool.size() / 4; i++) env.dram.rd_err_qid[pool[i]] = 1;
    env.dram.rd_err_every = 17;
    env.dram.rd_lat_min   = 100;
    env.dram.rd_lat_max   = 300;
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      ctx_traffic t;
      t         = new_traffic(pool);
      t.hot_n   = pool.size() / 4;
      t.hot_pct = 50;
      t.set_ops(45, 35, 5, 6, 6, 3);
      t.idle_pct       = rng.range(0, 20);
      env.ag[c].tr     = t;
      env.ag[c].credit = rng.range(8, 16);
    end
    env.set_random(n);
    env.wait_quiet();
    env.dram.rd_err_qid.delete();
    env.dram.rd_err_every = 0;
    env.set_random(n / 2);
    env.wait_quiet();
  endtask
endclass
