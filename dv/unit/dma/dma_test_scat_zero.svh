// dma_test_scat_zero: zero-length scatters with free. Phase 1: frames whose only scatter is a
// zero-length one with free, frames whose data scatters are followed by a zero-length one
// with free, and zero-length scatters without free; each release is checked to come after
// every read of the frame returned, each zero-length scatter gets its sequence number and a
// completion, writes nothing and retires. Phase 2: frames of runs of zero-length scatters, so
// that the 16-bit sequence number and retirement pointer wrap (n_zero_scatters, default
// 70000, over both ports).
class dma_test_scat_zero extends dma_test;
  function new(dma_env env, string name);
    super.new(env, name);
  endfunction

  virtual function void configure();
    traffic(0, 0, 0, 150);
    random_pressure(rng);
    for (int p = 0; p < 2; p++) begin
      env.sc[p].zero_pct      = 40;
      env.sc[p].tail_zero_pct = 50;
      env.sc[p].only_zero_pct = 30;
    end
  endfunction

  virtual task body();
    int n_zero = dma_component::plusarg_int("n_zero_scatters", 70000);
    env.wait_done(20);
    for (int p = 0; p < 2; p++) begin
      env.sc[p].zero_run = 250;
      env.sc[p].idle_pct = 0;
      env.sc[p].n_frames += (n_zero / 2 + 249) / 250;
    end
    env.wait_done(20);
    if (env.sb.seq_next > 65536) env.cov.hit("scatter_seq_wrapped");
  endtask

  virtual function void test_checks();
    env.cov.need("scatter_zero_length_free", 10);
    env.cov.need("scatter_zero_length", 10);
    env.cov.need("frame_released_zero_length_only", 10);
    if (dma_component::plusarg_int("n_zero_scatters", 70000) > 65536)
      env.cov.need("scatter_seq_wrapped");
  endfunction
endclass
