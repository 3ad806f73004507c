// ctx_test_wb_err: write-back errors. WRITE-heavy traffic over 3*WAYS qids in each of four sets
// (evictions) with FLUSHes; every write-back of a quarter of the qids, and every 13th other
// one, is answered with an error (DRAM not written). Checks: one OMR_ERR_CTX_WB report per
// failed write-back with its qid; data after a failed write-back is checked against every value
// the line or DRAM may hold (the specification does not say whether the cached value is kept).
class ctx_test_wb_err extends ctx_test;
  function new(ctx_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    int pool[$];
    env.cov.require("writeback_error");
    env.cov.require("err_report_wb");
    for (int k = 0; k < 4; k++) qids_in_set((7 * k + rng.range(0, 3)) % NSETS, 3 * CTX_WAYS, pool);
    for (int i = 0; i < pool.size() / 4; i++) env.dram.wr_err_qid[pool[i]] = 1;
    env.dram.wr_err_every = 13;
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      ctx_traffic t;
      t = new_traffic(pool);
      t.set_ops(30, 50, 5, 10, 3, 2);
      t.idle_pct       = rng.range(0, 20);
      env.ag[c].tr     = t;
      env.ag[c].credit = rng.range(4, 16);
    end
    env.set_random(n);
    env.wait_quiet();
    env.dram.wr_err_qid.delete();
    env.dram.wr_err_every = 0;
  endtask
endclass
