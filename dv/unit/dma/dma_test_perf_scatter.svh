// dma_test_perf_scatter: scatter throughput with the memory always ready (awready and wready
// high, B two cycles after the last W beat) and the RX buffer always ready with a two-cycle
// read latency. Both ports scatter 4 KB frames, each one scatter from offset 0 to a 4 KB
// aligned destination. The figure is the strobed W bytes over the cycles from the first to
// the last W beat. Target at enclosure-100g (requirements, line rate): one 64-byte beat per
// cycle; the test passes at 99% of it or more (the 1% allows for the window's edges). The
// requirements set no throughput target for boot-25g: there the figure is reported only.
class dma_test_perf_scatter extends dma_test;
  function new(dma_env env, string name);
    super.new(env, name);
  endfunction

  virtual function void configure();
    traffic(0, 0, 0, 100);
    no_pressure(30);
    for (int p = 0; p < 2; p++) begin
      env.sc[p].frame_len = PAGE_BYTES;
      env.sc[p].max_out   = 32;
    end
  endfunction

  virtual function void test_checks();
    longint cycles = env.mem.w_last_cycle - env.mem.w_first_cycle + 1;
    real    r = (env.mem.w_first_cycle < 0) ? 0.0 : real'(env.mem.w_bytes) / real'(cycles);
    dma_log::measure("scatter_4k_bytes_per_cycle", r, "bytes/cycle");
    if (DATA_W != 512) return;
    dma_log::measure("scatter_line_rate_target", real'(KEEP_W), "bytes/cycle");
    void'(dma_log::check(
        r >= 0.99 * real'(KEEP_W),
        "perf",
        $sformatf(
            "scatter throughput %0.2f bytes/cycle, line rate is %0d", r, KEEP_W)
    ));
  endfunction
endclass
