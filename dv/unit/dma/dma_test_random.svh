// dma_test_random: every client at once with random traffic, random backpressure on every
// ready, random memory latency with interleaved and out-of-order read data and out-of-order
// write responses, random RX buffer latency and random client weights. No error responses
// (dma_test_random_err adds them).
class dma_test_random extends dma_test;
  function new(dma_env env, string name);
    super.new(env, name);
  endfunction

  virtual function void configure();
    traffic(250, 150, 150, 100);
    random_pressure(rng);
  endfunction

  virtual function void test_checks();
    env.cov.need("axi_r_interleaved");
    env.cov.need("axi_b_out_of_order");
  endfunction
endclass
