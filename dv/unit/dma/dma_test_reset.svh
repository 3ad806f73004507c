// dma_test_reset: reset under traffic. Random traffic on every client (with some error
// responses); three times, at a random cycle, the engine is reset for 2 to 20 cycles together
// with the memory model, the RX buffer and the clients (everything in flight is dropped, the
// bytes of dropped writes become don't-care in the expected image). Right after each reset
// the engine's outputs must be idle (no valid, sequence number, retirement pointer and gauges
// zero); then the traffic goes on and is checked as after the first reset.
class dma_test_reset extends dma_test;
  function new(dma_env env, string name);
    super.new(env, name);
  endfunction

  virtual function void configure();
    traffic(300, 200, 200, 120);
    random_pressure(rng);
    env.mem.plan.rd_burst_pm = 10;
    env.mem.plan.wr_burst_pm = 10;
  endfunction

  virtual task body();
    for (int i = 0; i < 3; i++) begin
      env.wait_cycles(rng.range(2000, 6000));
      env.request_reset(rng.range(2, 20));
      env.wait_cycles(30);
    end
  endtask

  virtual function void test_checks();
    env.cov.need("reset_under_traffic", 3);
  endfunction
endclass
