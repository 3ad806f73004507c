// omr_e2e_perf_rate: 64-byte Writes across many QPs with the MAC always ready (Architecture,
// Targets: at least one frame per 5 core_clk cycles over the steady state). +qps=N [256]
// connections (at most the configuration's QPs), +writes=N [16] per connection, all
// WQEs in DRAM before one doorbell per connection; only the last WQE of each connection is
// signaled. After the run (every result checked by the scoreboard) the rate is taken from
// A's data frames between the 10th and 90th percentile of their last beats:
//   MEASURE write64_core_cycles_per_frame_<config>   (target at most 5)
//   MEASURE write64_frames_per_core_cycle_<config>    (target at least 0.2)
// A figure above the target fails the test (the figures are printed either way). Over the same
// window the test prints, per instance, each unit-boundary channel's busy cycles (valid and
// ready) and stalled cycles (valid, not ready: the receiving unit holds it) and the RX
// parser's drops, from the bench's monitors (omr_unit_rate), so a missed rate names its unit:
//   UNIT_RATE <A|B> <channel>: <busy> busy, <stalled> stalled of <window> cycles
class omr_e2e_perf_rate extends omr_e2e_base;
  virtual task body();
    omr_cq           cq;
    omr_wqe          w;
    omr_ref_msg      m;
    omr_frame        fr                              [$];
    longint unsigned t                               [$];
    int unsigned     n_qps = plusarg_int("qps", 256);
    int unsigned     per = plusarg_int("writes", 16);
    int unsigned     lo;
    int unsigned     hi;
    real             cpf;
    if (n_qps > omr_tb_cfg_pkg::NUM_QP) n_qps = omr_tb_cfg_pkg::NUM_QP;
    info($sformatf("64-byte Writes: %0d connections x %0d, MAC always ready", n_qps, per));
    push_pct        = 0;
    max_outstanding = per;
    setup_eq();
    for (int i = 0; i < 2; i++) begin
      make_cq(i, 0, 12, 1'b1, cq);
      make_cq(i, 1, 12, 1'b1, cq);
    end
    connect(n_qps, int'(`OMR_MTU_1024), 1'b0, 0, 1);
    for (int i = 0; i < 2; i++) make_regions(i, 1, 65536, 1, n_qps * per * 160 + 65536);
    env.enable();
    foreach (conns[c]) begin
      for (int unsigned k = 0; k < per; k++) begin
        w       = write_wqe(conns[c], 0, 1'b0, 64, 1, 1'b0);
        w.flags = (k == per - 1) ? 8'(1 << `OMR_WQF_SIGNALED) : 8'h00;
        post(conns[c], 0, w, 1'b0, m);
      end
    end
    env.wd.set_note("doorbells");
    foreach (conns[c]) ring(conns[c], 0);
    drain_traffic("64-byte Writes");
    finish_e2e();
    drain_data_frames(0, fr);
    foreach (fr[i]) t.push_back(fr[i].last_cycle);
    lo = t.size() / 10;
    hi = (t.size() * 9) / 10;
    if (check(
            hi > lo + 1 && t[hi] > t[lo],
            $sformatf(
                "rate measurement: %0d data frames from A", t.size())
        )) begin
      cpf = real'(t[hi] - t[lo]) / real'(hi - lo);
      $display("MEASURE write64_core_cycles_per_frame_%s %0.3f core_cycles",
               omr_tb_cfg_pkg::CFG_NAME, cpf);
      $display("MEASURE write64_frames_per_core_cycle_%s %0.3f frames_per_cycle",
               omr_tb_cfg_pkg::CFG_NAME, 1.0 / cpf);
      print_unit_rate(t[lo], t[hi]);
      void'(check(
          cpf <= 5.0, $sformatf("target: at most 5 core_clk cycles per frame; measured %0.3f", cpf)
      ));
    end
  endtask

  // Busy and stalled cycles of each unit-boundary channel of both instances between cycles c0
  // and c1 (the rate window). A report without samples would read as all idle, so it fails.
  function void print_unit_rate(longint unsigned c0, longint unsigned c1);
    longint unsigned b;
    longint unsigned st;
    if (!check(omr_unit_rate::sampled(), "unit-boundary monitors sampled the run")) return;
    for (int node = 0; node < 2; node++) begin
      for (int ch = 0; ch < omr_unit_rate::N_CH; ch++) begin
        b  = omr_unit_rate::at(1'b0, node, ch, c1) - omr_unit_rate::at(1'b0, node, ch, c0);
        st = omr_unit_rate::at(1'b1, node, ch, c1) - omr_unit_rate::at(1'b1, node, ch, c0);
        $display("UNIT_RATE %s %s: %0d busy, %0d stalled of %0d cycles", node == 0 ? "A" : "B",
                 omr_unit_rate::name[ch], b, st, c1 - c0);
      end
    end
  endfunction

  // A's data frames gathered by the base test's TX channel, in order.
  function void drain_data_frames(int node, ref omr_frame q[$]);
    omr_frame all[$];
    omr_pkt   p;
    drain(tx[node], all);
    foreach (all[i]) begin
      p = omr_wire::parse(all[i].data);
      if (p.is_transport && p.opcode != `OMR_OPC_ACK) q.push_back(all[i]);
    end
  endfunction

  function new(string name, omr_env env);
    super.new(name, env);
  endfunction
endclass
