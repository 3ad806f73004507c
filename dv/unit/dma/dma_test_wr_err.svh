// dma_test_wr_err: error responses on writes. Many write bursts of the context, completion and
// scatter clients return SLVERR or DECERR (error pages and random bursts); every completion's
// err flag, the retirement pointer and the memory contents are checked.
class dma_test_wr_err extends dma_test;
  function new(dma_env env, string name);
    super.new(env, name);
  endfunction

  virtual function void configure();
    traffic(0, 0, 200, 120);
    random_pressure(rng);
    env.mem.plan.wr_page_pm  = 80;
    env.mem.plan.wr_burst_pm = 80;
  endfunction

  virtual function void test_checks();
    for (int c = 0; c < 2; c++) env.cov.need({wr_name(c), "_completion_with_err"}, 5);
    for (int p = 0; p < 2; p++) env.cov.need({sc_name(p), "_completion_with_err"}, 5);
  endfunction
endclass
