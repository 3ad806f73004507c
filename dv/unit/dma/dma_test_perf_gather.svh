// dma_test_perf_gather: gather throughput with the memory always ready (arready high, a fixed
// 30-cycle latency, R beats back to back) and the payload always taken. Phase 1: the request
// stream alone, phase 2: the response stream alone, each with n_pkt packets of one 4 KB
// fragment on a page boundary (+perf_pkts=N, default 200); phase 3: both streams with N/2
// random fragments each (reported only).
// A phase's figure is its payload bytes over the cycles from its first to its last payload
// beat; the AXI R beats per cycle over the phase are reported beside it. Target at
// enclosure-100g (requirements, line rate): one 64-byte beat per cycle; phases 1 and 2 pass
// at 99% of it or more (the 1% allows for the window's edges). The requirements set no
// throughput target for boot-25g: there the figures are reported and not judged.
class dma_test_perf_gather extends dma_test;
  real rate  [3];
  real r_rate[3];

  function new(dma_env env, string name);
    super.new(env, name);
  endfunction

  virtual function void configure();
    traffic(0, 0, 0, 0);
    no_pressure(30);
    for (int g = 0; g < 2; g++) begin
      env.gat[g].pkt_len  = PAGE_BYTES;
      env.gat[g].max_pkts = 64;
    end
  endfunction

  // Starts a phase of n more packets on stream g with fresh throughput counters.
  function void phase(int g, int n);
    env.gat[g].first_beat_cycle = -1;
    env.gat[g].n_bytes          = 0;
    env.gat[g].n_todo += n;
    env.mem.r_first_cycle = -1;
    env.mem.r_beats       = 0;
  endfunction

  // Both streams' payload bytes over the cycles from the first to the last payload beat of
  // either stream.
  function real rate_both();
    longint first = env.gat[G_REQ].first_beat_cycle;
    longint last = env.gat[G_REQ].last_beat_cycle;
    if (first < 0 || (env.gat[G_RSP].first_beat_cycle >= 0 &&
                      env.gat[G_RSP].first_beat_cycle < first))
      first = env.gat[G_RSP].first_beat_cycle;
    if (env.gat[G_RSP].last_beat_cycle > last) last = env.gat[G_RSP].last_beat_cycle;
    if (first < 0 || last < first) return 0.0;
    return real'(env.gat[G_REQ].n_bytes + env.gat[G_RSP].n_bytes) / real'(last - first + 1);
  endfunction

  // AXI R beats per cycle from the phase's first to its last R beat.
  function real r_rate_now();
    longint cycles = env.mem.r_last_cycle - env.mem.r_first_cycle + 1;
    if (env.mem.r_first_cycle < 0 || cycles <= 0) return 0.0;
    return real'(env.mem.r_beats) / real'(cycles);
  endfunction

  function real rate_of(int g);
    longint cycles = env.gat[g].last_beat_cycle - env.gat[g].first_beat_cycle + 1;
    if (env.gat[g].first_beat_cycle < 0 || cycles <= 0) return 0.0;
    return real'(env.gat[g].n_bytes) / real'(cycles);
  endfunction

  virtual task body();
    int n = dma_component::plusarg_int("perf_pkts", 200);
    for (int g = 0; g < 2; g++) begin
      phase(g, n);
      env.wait_done(20);
      rate[g]   = rate_of(g);
      r_rate[g] = r_rate_now();
    end
    for (int g = 0; g < 2; g++) begin
      env.gat[g].pkt_len = 0;
      env.gat[g].err_pct = 0;
      phase(g, n / 2);
    end
    env.wait_done(20);
    rate[2]   = rate_both();
    r_rate[2] = r_rate_now();
  endtask

  virtual function void test_checks();
    dma_log::measure("gather_req_4k_bytes_per_cycle", rate[0], "bytes/cycle");
    dma_log::measure("gather_rsp_4k_bytes_per_cycle", rate[1], "bytes/cycle");
    dma_log::measure("gather_both_random_bytes_per_cycle", rate[2], "bytes/cycle");
    dma_log::measure("gather_req_4k_axi_r_beats_per_cycle", r_rate[0], "beats/cycle");
    dma_log::measure("gather_rsp_4k_axi_r_beats_per_cycle", r_rate[1], "beats/cycle");
    dma_log::measure("gather_both_random_axi_r_beats_per_cycle", r_rate[2], "beats/cycle");
    if (DATA_W != 512) return;
    dma_log::measure("gather_line_rate_target", real'(KEEP_W), "bytes/cycle");
    for (int g = 0; g < 2; g++) begin
      void'(dma_log::check(
          rate[g] >= 0.99 * real'(KEEP_W),
          "perf",
          $sformatf(
              "%s gather throughput %0.2f bytes/cycle, line rate is %0d",
              gat_name(
                  g
              ),
              rate[g],
              KEEP_W)
      ));
    end
  endfunction
endclass
