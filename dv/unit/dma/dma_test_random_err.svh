// dma_test_random_err: dma_test_random with SLVERR and DECERR by address (error pages) and by
// schedule (random bursts) on reads and writes, and more err-marked gather fragments.
class dma_test_random_err extends dma_test;
  function new(dma_env env, string name);
    super.new(env, name);
  endfunction

  virtual function void configure();
    traffic(250, 150, 150, 100);
    random_pressure(rng);
    env.mem.plan.rd_page_pm  = 30;
    env.mem.plan.wr_page_pm  = 30;
    env.mem.plan.rd_burst_pm = 20;
    env.mem.plan.wr_burst_pm = 20;
    for (int g = 0; g < 2; g++) env.gat[g].err_pct = 10;
  endfunction

  virtual function void test_checks();
    for (int c = 0; c < NUM_RD; c++) env.cov.need({rd_name(c), "_response_with_err"});
    for (int g = 0; g < 2; g++) env.cov.need({gat_name(g), "_packet_with_err"});
    for (int c = 0; c < 2; c++) env.cov.need({wr_name(c), "_completion_with_err"});
    for (int p = 0; p < 2; p++) env.cov.need({sc_name(p), "_completion_with_err"});
  endfunction
endclass
