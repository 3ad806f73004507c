// ctx_test_storm: response storm. Every client at full credit with no idle cycle (credit 16,
// or CTX_ROB/6 where that is less, so that six full credits fit in the cache), READ and WRITE
// over a pool of hot qids (installed first, hits) and cold ones (misses), DMA always ready and
// fast, so responses come back on all six ports at once. The bound checker fails a response
// beyond the requests outstanding; the agents fail a response with an unknown tag.
class ctx_test_storm extends ctx_test;
  function new(ctx_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    int hot    [$];
    int pool   [$];
    int credit;
    env.cov.require("all_clients_at_full_credit");
    // Full credit on all six clients at once fits in the cache only when the six credits fit in
    // its CTX_ROB entries: 16 at enclosure-100g, 2 at boot-25g.
    credit = CTX_ROB / NUM_CLIENTS;
    if (credit > 16) credit = 16;
    if (credit < 1) credit = 1;
    random_qids(CTX_ENTRIES / 2, hot);
    foreach (hot[i]) void'(env.ag[i%NUM_CLIENTS].push(`OMR_CTX_OP_INSTALL, hot[i], rng.line()));
    env.wait_quiet();
    pool = hot;
    random_qids(2 * CTX_ENTRIES, pool);
    env.dram.rd_lat_min    = 20;
    env.dram.rd_lat_max    = 120;
    env.dram.wr_lat_max    = 40;
    env.dram.rd_ready_pct  = 100;
    env.dram.wr_ready_pct  = 100;
    env.dram.wrd_ready_pct = 100;
    env.dram.beat_gap_pct  = 0;
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      ctx_traffic t;
      t         = new_traffic(pool);
      t.hot_n   = hot.size();
      t.hot_pct = 60;
      t.set_ops(60, 40, 0, 0, 0, 0);
      t.idle_pct       = 0;
      env.ag[c].tr     = t;
      env.ag[c].credit = credit;
    end
    env.set_random(n);
    env.wait_quiet();
  endtask
endclass
