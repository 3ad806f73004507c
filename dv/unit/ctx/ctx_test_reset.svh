// ctx_test_reset: reset under traffic. Several times: random traffic, then rst for 1 to 20
// cycles at a random moment with requests, fills and write-backs in flight. The bench drops
// everything in flight (the DMA engine is reset with the cache) and the model takes DRAM as
// the truth. Then 300 quiet cycles in which any response (unknown tag) or any DMA request
// fails the test (no phantom), a DBG_WAY sweep of every way that must find no valid line, and
// a READ of every qid touched before, which must return DRAM contents (no stale line).
class ctx_test_reset extends ctx_test;
  function new(ctx_env env, string name);
    super.new(env, name);
  endfunction

  task sweep_cold();
    ctx_op sweep[$];
    for (int s = 0; s < NSETS; s++) begin
      for (int w = 0; w < CTX_WAYS; w++) begin
        sweep.push_back(env.ag[CL_DBG].push(`OMR_CTX_OP_DBG_WAY, (s << WAY_W) | w));
      end
    end
    env.wait_quiet();
    if (!dbg_info_defined()) return;
    foreach (sweep[i]) begin
      ctx_report::check(!dbg_info_valid(sweep[i].rsp_info), $sformatf(
                        "after reset, %s shows a valid line of qid %0d",
                        sweep[i].str(),
                        dbg_info_owner(
                            sweep[i].rsp_info, sweep[i].qid >> WAY_W
                        )
                        ));
    end
  endtask

  virtual task body();
    int pool   [$];
    int resets;
    resets = plusarg_int("resets", 5);
    env.cov.require("reset_with_traffic_outstanding");
    random_qids(2 * CTX_ENTRIES, pool);
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      ctx_traffic t;
      t                = new_traffic(pool);
      t.hot_n          = pool.size() / 8;
      t.hot_pct        = 50;
      t.idle_pct       = rng.range(0, 20);
      env.ag[c].tr     = t;
      env.ag[c].credit = rng.range(4, 16);
    end
    for (int r = 0; r < resets; r++) begin
      longint rd0;
      longint wr0;
      env.set_random(n);
      env.wait_cycles(rng.range(300, 3000));
      env.apply_reset(rng.range(1, 20));
      rd0 = env.dram.n_rd;
      wr0 = env.dram.n_wr;
      env.wait_cycles(300);
      ctx_report::check(env.dram.n_rd == rd0 && env.dram.n_wr == wr0,
                        "DMA request after reset with no client request");
      sweep_cold();
      foreach (env.sb.lines[q]) void'(env.ag[q%NUM_CLIENTS].push(`OMR_CTX_OP_READ, q));
      env.wait_quiet();
    end
    env.set_random(n);
    env.wait_quiet();
  endtask
endclass
