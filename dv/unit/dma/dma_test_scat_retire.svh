// dma_test_scat_retire: scatters with slow write responses. Both scatter ports and the
// completion client write while B responses take 100 to 600 cycles and come out of order;
// the scoreboard checks every cycle that the retirement pointer never passes a scatter whose
// writes are not all answered, and that completions wait for their write responses. The
// scenario needs a retirement lag of at least 8 scatters and out-of-order B responses.
class dma_test_scat_retire extends dma_test;
  function new(dma_env env, string name);
    super.new(env, name);
  endfunction

  virtual function void configure();
    traffic(0, 0, 0, 150);
    random_pressure(rng);
    env.wr[WR_CPL].n_todo = 150;
    env.mem.wr_lat_min    = 100;
    env.mem.wr_lat_max    = 600;
    env.mem.aw_rdy_pct    = 90;
    env.mem.w_rdy_pct     = 90;
    for (int p = 0; p < 2; p++) env.sc[p].max_out = 32;
  endfunction

  virtual function void test_checks();
    env.cov.need("scatter_retire_lag_max", 8);
    env.cov.need("axi_b_out_of_order");
  endfunction
endclass
