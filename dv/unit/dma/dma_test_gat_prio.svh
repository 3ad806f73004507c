// dma_test_gat_prio: response stream priority over the request stream at the AXI read port.
// Both gather streams are kept full (fragments always offered, payload always taken) against
// a memory with 50 to 150 cycles of latency, so that both hold fragments they cannot issue;
// dma_prio_mon fails the test on a request-stream AR burst while the response stream is
// backlogged. Measured: the response stream's share of the AR bursts while both are
// backlogged.
class dma_test_gat_prio extends dma_test;
  dma_prio_mon prio;

  function new(dma_env env, string name);
    super.new(env, name);
    prio = new(env.sb);
    env.all.push_back(prio);
  endfunction

  virtual function void configure();
    traffic(0, 300, 0, 0);
    no_pressure(50);
    env.mem.rd_lat_max   = 150;
    env.mem.r_in_order   = 1'b0;
    env.mem.r_switch_pct = 30;
    prio.vif             = env.gat_vif;
    for (int g = 0; g < 2; g++) begin
      env.gat[g].err_pct  = 0;
      env.gat[g].zero_pct = 0;
      env.gat[g].max_pkts = 64;
    end
  endfunction

  virtual function void test_checks();
    real             share;
    longint unsigned n = prio.n_ar_both[0] + prio.n_ar_both[1];
    share = (n == 0) ? 0.0 : 100.0 * real'(prio.n_ar_both[G_RSP]) / real'(n);
    dma_log::measure("gather_rsp_ar_share_both_backlogged", share, "percent");
    $display("[cycle %0d] prio: response stream backlogged %0d cycles, both %0d cycles, %0d %s",
             env.cycle, prio.n_backlog_cycles, prio.n_both_cycles, prio.n_violations, "violations");
    void'(dma_log::check(
        prio.n_backlog_cycles >= 1000,
        "prio",
        $sformatf(
            "the scenario needs the response stream backlogged for 1000 cycles, seen %0d",
            prio.n_backlog_cycles)
    ));
    void'(dma_log::check(
        prio.n_both_cycles >= 100,
        "prio",
        $sformatf(
            "the scenario needs both streams backlogged for 100 cycles, seen %0d",
            prio.n_both_cycles)
    ));
  endfunction
endclass
