// dma_test_rd_id_full: every read ID in use. The three read clients keep up to 32 short reads
// each (1 to 64 bytes, so that each is one burst of one reorder chunk) in flight against a
// slow memory (300 to 600 cycles), with both gather streams adding short fragments, so that
// AXI_RD_OUT reads are outstanding and bursts wait for a read ID. The AXI checker bounds the
// outstanding reads and checks that their IDs are distinct. The scenario needs cycles with
// AXI_RD_OUT reads outstanding and read-ID stall events (ev_pulse bit 5).
class dma_test_rd_id_full extends dma_test;
  function new(dma_env env, string name);
    super.new(env, name);
  endfunction

  virtual function void configure();
    traffic(300, 100, 0, 0);
    no_pressure(300);
    env.mem.rd_lat_max   = 600;
    env.mem.r_in_order   = 1'b0;
    env.mem.r_switch_pct = 50;
    for (int c = 0; c < NUM_RD; c++) begin
      env.rd[c].len_fixed = 0;
      env.rd[c].short_max = 64;
      env.rd[c].max_out   = 32;
    end
    for (int g = 0; g < 2; g++) begin
      env.gat[g].frag_max = 64;
      env.gat[g].max_pkts = 32;
    end
  endfunction

  virtual function void test_checks();
    env.cov.need("reads_outstanding_at_max_cycles");
    env.cov.need("ev_read_id_stall_cycles");
  endfunction
endclass
