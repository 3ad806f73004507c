// ctx_test_set_conflict: set conflicts. Four clients run random READ, WRITE, FLUSH and INVAL
// traffic over 3*WAYS qids in each of two sets (evictions, one fill per set, conflicting misses
// waiting); the other two clients READ and WRITE background qids of other sets, one qid per
// set, installed first. The background qids must never be filled again (their sets see no
// other traffic), and their response latency is printed: a conflicting miss must not block
// other sets.
class ctx_test_set_conflict extends ctx_test;
  function new(ctx_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    int         pool      [$];
    int         bg        [$];
    int         s1;
    int         s2;
    ctx_traffic t;
    ctx_traffic tb;
    bit         is_bg     [int];
    int         n_bg_fill;
    env.cov.require("set_conflict_candidate");
    env.cov.require("dma_write");
    s1 = rng.range(0, NSETS - 1);
    s2 = (s1 + 1 + rng.range(0, NSETS - 2)) % NSETS;
    qids_in_set(s1, 3 * CTX_WAYS, pool);
    qids_in_set(s2, 3 * CTX_WAYS, pool);
    for (int s = 0; s < NSETS && bg.size() < 16; s++) begin
      if (s != s1 && s != s2) qids_in_set(s, 1, bg);
    end
    foreach (bg[i]) begin
      is_bg[bg[i]] = 1;
      void'(env.ag[4].push(`OMR_CTX_OP_INSTALL, bg[i], rng.line()));
    end
    env.wait_quiet();
    env.dram.fill_events.delete();
    foreach (bg[i]) env.sb.lat_watch_q[bg[i]] = 1;
    env.dram.rd_lat_min = 100;
    env.dram.rd_lat_max = 300;
    t                   = new_traffic(pool);
    t.set_ops(40, 40, 0, 8, 7, 5);
    t.idle_pct = 5;
    tb         = new_traffic(bg);
    tb.set_ops(50, 50, 0, 0, 0, 0);
    tb.idle_pct = 30;
    for (int c = 0; c < 4; c++) begin
      env.ag[c].tr     = t;
      env.ag[c].credit = 16;
    end
    env.ag[4].tr = tb;
    env.ag[5].tr = tb;
    env.set_random(n);
    env.wait_quiet();
    n_bg_fill = 0;
    foreach (env.dram.fill_events[i]) if (is_bg.exists(env.dram.fill_events[i])) n_bg_fill++;
    ctx_report::check(n_bg_fill == 0, $sformatf(
                      "%0d fills of background qids, whose lines nothing could evict", n_bg_fill));
    env.sb.lat_watch.print("(background hits in other sets during set conflicts)");
  endtask
endclass
