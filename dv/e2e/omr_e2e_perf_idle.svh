// omr_e2e_perf_idle: 4 KB Writes over 64 QPs with both MACs paced at the port rate
// (Architecture, Targets: TX idle on under 3% of the cycles with tready high and work
// pending). +qps=N [64] connections, +writes=N [16] per connection, MTU 4096 (the
// configuration's largest at boot-25g), one SGE each; each connection writes the same 4 KB of
// source to the same destination area every time, so memory stays small and the final
// contents are known. All WQEs are in DRAM before one doorbell per connection; contexts, WQEs
// and keys fit the caches. The steady-state window runs from 10% to 90% of A's data frames:
//   MEASURE tx_idle_pct_4k_<config>   (target under 3)
// A figure at or above the target fails the test (the figure is printed either way).
class omr_e2e_perf_idle extends omr_e2e_base;
  omr_e2e_tx_idle_mon mon;

  function new(string name, omr_env env);
    super.new(name, env);
    mon = new("tx_idle", this, env.node[0].mac);
    env.add_extension(mon);
  endfunction

  virtual function void configure();
    super.configure();
    for (int i = 0; i < 2; i++) begin
      env.node[i].mac.tx_pace_gbps = omr_tb_cfg_pkg::LINK_GBPS;
      env.node[i].mac.rx_pace_gbps = omr_tb_cfg_pkg::LINK_GBPS;
    end
  endfunction

  virtual task body();
    omr_cq                  cq;
    omr_wqe                 w;
    omr_ref_msg             m;
    omr_mr                  dmr;
    int unsigned            n_qps = plusarg_int("qps", 64);
    int unsigned            per = plusarg_int("writes", 16);
    int unsigned            len = 4096;
    longint unsigned        total;
    int unsigned            pkts;
    bit              [63:0] rva                                          [$];
    bit              [31:0] rkey                                         [$];
    bit              [63:0] sva                                          [$];
    int unsigned            code = $clog2(omr_tb_cfg_pkg::MAX_MTU / 256);
    if (n_qps > omr_tb_cfg_pkg::NUM_QP) n_qps = omr_tb_cfg_pkg::NUM_QP;
    info($sformatf(
         "4 KB Writes: %0d connections x %0d, MACs paced at %0d Gb/s",
         n_qps,
         per,
         omr_tb_cfg_pkg::LINK_GBPS
         ));
    push_pct        = 0;
    max_outstanding = per;
    setup_eq();
    for (int i = 0; i < 2; i++) begin
      make_cq(i, 0, 12, 1'b1, cq);
      make_cq(i, 1, 12, 1'b1, cq);
    end
    connect(n_qps, int'(code), 1'b0, 0, 1);
    for (int i = 0; i < 2; i++)
      make_regions(i, 1, n_qps * len + 8192, 1, n_qps * (len + 256) + 65536);
    env.enable();
    foreach (conns[c]) begin
      rva.push_back(dst_area(1, len, 1'b0, dmr));
      rkey.push_back(dmr.key());
      sva.push_back(src[0][0].va + 64'(c * len));
    end
    foreach (conns[c]) begin
      for (int unsigned k = 0; k < per; k++) begin
        w       = new_wqe(`OMR_WOP_WRITE);
        w.flags = (k == per - 1) ? 8'(1 << `OMR_WQF_SIGNALED) : 8'h00;
        w.raddr = rva[c];
        w.rkey  = rkey[c];
        w.add_sge(sva[c], len, src[0][0].key());
        post(conns[c], 0, w, 1'b0, m);
      end
    end
    pkts  = (len + conns[0].qp[0].mtu() - 1) / conns[0].qp[0].mtu();
    total = 64'(n_qps) * 64'(per) * 64'(pkts);
    env.wd.set_note("doorbells and the steady state");
    fork
      foreach (conns[c]) begin
        ring(conns[c], 0);
        mon.posted += 64'(per) * 64'(pkts);
      end
      begin
        while (mon.sent < total / 10) env.wait_core(1);
        mon.active = 1'b1;
        while (mon.sent < (total * 9) / 10 && mon.sent < mon.posted) env.wait_core(1);
        mon.active = 1'b0;
      end
    join_none
    drain_traffic("4 KB Writes");
    finish_e2e();
    if (check(
            mon.cyc_ready_pending != 0,
            $sformatf(
                "idle measurement: %0d cycles with tready high and work pending in the window",
                mon.cyc_ready_pending)
        )) begin
      $display("MEASURE tx_idle_pct_4k_%s %0.3f percent", omr_tb_cfg_pkg::CFG_NAME, mon.idle_pct());
      info($sformatf(
           "window: %0d mac_clk cycles, %0d with tready high and work pending, %0d of them idle",
           mon.cyc_total,
           mon.cyc_ready_pending,
           mon.cyc_idle
           ));
      void'(check(
          mon.idle_pct() < 3.0,
          $sformatf(
              "target: under 3%% of those cycles idle; measured %0.3f%%", mon.idle_pct())
      ));
    end
  endtask
endclass
