// dma_test_rob_full: the read reorder buffer full. Every read client and both gather streams
// keep many 4 KB reads in flight against a slow memory (400 to 800 cycles to the first beat),
// so that bursts wait for reorder space; the AXI checker bounds the bytes of outstanding read
// bursts by ROB_BYTES, the scoreboard checks every response. The scenario needs ROB-full
// stall events (ev_pulse bit 4).
class dma_test_rob_full extends dma_test;
  function new(dma_env env, string name);
    super.new(env, name);
  endfunction

  virtual function void configure();
    traffic(60, 60, 0, 0);
    no_pressure(400);
    env.mem.rd_lat_max   = 800;
    env.mem.r_in_order   = 1'b0;
    env.mem.r_switch_pct = 50;
    for (int c = 0; c < NUM_RD; c++) begin
      env.rd[c].len_fixed = MAX_LEN;
      env.rd[c].aligned   = rng.chance(50);
      env.rd[c].max_out   = 16;
      env.rd[c].rdy_pct   = 90;
    end
    for (int g = 0; g < 2; g++) begin
      env.gat[g].pkt_len  = PAGE_BYTES;
      env.gat[g].max_pkts = 32;
      env.gat[g].rdy_pct  = 90;
    end
  endfunction

  virtual function void test_checks();
    env.cov.need("ev_rob_full_stall_cycles");
  endfunction
endclass
