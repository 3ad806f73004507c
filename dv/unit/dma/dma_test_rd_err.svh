// dma_test_rd_err: error responses on reads and gathers. Many read bursts return SLVERR or
// DECERR (error pages and random bursts, on all beats, the last beat, from a beat on or on
// one beat) and many gather fragments are err-marked; the read clients' err flags (from the
// first errored burst on), the gather packets' err on the last beat, the zero bytes of marked
// fragments and the untouched data of the other beats are checked.
class dma_test_rd_err extends dma_test;
  function new(dma_env env, string name);
    super.new(env, name);
  endfunction

  virtual function void configure();
    traffic(200, 200, 0, 0);
    random_pressure(rng);
    env.mem.plan.rd_page_pm  = 80;
    env.mem.plan.rd_burst_pm = 80;
    for (int g = 0; g < 2; g++) env.gat[g].err_pct = 15;
  endfunction

  virtual function void test_checks();
    for (int c = 0; c < NUM_RD; c++) env.cov.need({rd_name(c), "_response_with_err"}, 5);
    for (int g = 0; g < 2; g++) env.cov.need({gat_name(g), "_packet_with_err"}, 5);
    for (int g = 0; g < 2; g++) env.cov.need({gat_name(g), "_err_marked_fragment"}, 5);
  endfunction
endclass
