// omr_e2e_perf_send: 64-byte Sends over many QPs at the responder (+test=perf_send).
// Architecture, Targets and their measurement: 64-byte Sends over 256 QPs with receive WQEs
// in their descriptor cells, the responder takes at least one Send per 5 core_clk cycles,
// receive CQEs in MSN order per QP. +qps [256] connections, +sends [8] Sends of 64 bytes each
// per phase, MAC always ready; B posts every receive WQE of a phase (one 64-byte buffer each,
// plus up to 64 bytes of slack) and rings its RQ doorbells before A posts the phase's Sends
// (all in DRAM) and rings one SQ doorbell per connection.
// The responder's rate: the cycles of the request descriptors the responder takes from the RX
// parser (omr_unit_stamps RXREQ of B, the unit boundary rxp -> resp), between the 10th and
// 90th percentile of the phase's descriptors, per descriptor. A's data frame rate over the
// same percentiles is printed beside it (the responder cannot take Sends faster than A sends
// them, so a figure limited by A shows there).
//   phase base    MEASURE send64_core_cycles_per_send_<config> (target at most 5, checked
//                 when +slow_rq=0)
//   +slow_rq=1    a second phase on the same connections with connection 0's RQ ring at B
//                 read +rq_lat [2,000] cycles late (an address-range latency on its ring: its
//                 receive WQE refills take that long): MEASURE
//                 send64_core_cycles_per_send_slow_rq_<config>; the other QPs' rate within
//                 10% of the base phase's (the ratio of rates base / slow at least 0.90:
//                 MEASURE send64_slow_rq_rate_ratio_<config>, checked). The slow connection's
//                 +sends Sends are among the descriptors counted (1 in +qps).
// Receive CQEs in MSN order per QP and every byte placed are checked by the scoreboard and the
// reference model (per-stream CQE order at poll time).
class omr_e2e_perf_send extends omr_e2e_base;
  int unsigned n_qps;
  int unsigned n_sends;
  bit          slow_rq;
  int unsigned rq_lat;

  function new(string name, omr_env env);
    super.new(name, env);
    n_qps   = plusarg_int("qps", 256);
    n_sends = plusarg_int("sends", 8);
    slow_rq = plusarg_int("slow_rq", 0) != 0;
    rq_lat  = plusarg_int("rq_lat", 2000);
    if (n_qps > omr_tb_cfg_pkg::NUM_QP / 2) n_qps = omr_tb_cfg_pkg::NUM_QP / 2;
  endfunction

  // One phase; returns B's cycles per request descriptor (0 when not measured: an error).
  task run_phase(string phase, output real cps);
    omr_wqe          w;
    omr_ref_msg      m;
    longint unsigned t_start = env.core.cycle;
    longint unsigned t_end;
    longint unsigned t   [$];
    longint unsigned ta  [$];
    omr_frame        fa  [$];
    omr_pkt          p;
    int unsigned     lo;
    int unsigned     hi;
    cps = 0.0;
    env.wd.set_note({"64-byte Sends, phase ", phase});
    foreach (conns[c]) begin
      for (int unsigned k = 0; k < n_sends; k++) post_recv_for(conns[c], 1, 64, 1, 1'b0);
      ring_rq(conns[c], 1);
    end
    drain(tx[0], fa);
    fa.delete();
    foreach (conns[c]) begin
      for (int unsigned k = 0; k < n_sends; k++) begin
        w       = send_wqe(conns[c], 0, 1'b0, 64, 1, 1'b0);
        w.flags = (k == n_sends - 1) ? 8'(1 << `OMR_WQF_SIGNALED) : 8'h00;
        post(conns[c], 0, w, 1'b0, m);
      end
    end
    foreach (conns[c]) ring(conns[c], 0);
    drain_traffic({"64-byte Sends, phase ", phase});
    t_end = env.core.cycle;
    for (int i = 0; i < omr_unit_stamps::t[1][omr_unit_stamps::RXREQ].size(); i++) begin
      longint unsigned s = omr_unit_stamps::t[1][omr_unit_stamps::RXREQ][i];
      if (s >= t_start && s <= t_end) t.push_back(s);
    end
    drain(tx[0], fa);
    foreach (fa[i]) begin
      p = omr_wire::parse(fa[i].data);
      if (p.is_transport && p.opcode != `OMR_OPC_ACK) ta.push_back(fa[i].last_cycle);
    end
    lo = t.size() / 10;
    hi = (t.size() * 9) / 10;
    if (!check(t.size() >= n_qps * n_sends && hi > lo + 1 && t[hi] > t[lo],
               $sformatf("phase %s: %0d responder request descriptors for %0d Sends", phase,
                         t.size(), n_qps * n_sends)))
      return;
    cps = real'(t[hi] - t[lo]) / real'(hi - lo);
    if (ta.size() > 10)
      info($sformatf("phase %s: A's data frames %0.3f core cycles apart (10th to 90th of %0d)",
                     phase, real'(ta[(ta.size()*9)/10] - ta[ta.size()/10]) /
                         real'((ta.size() * 9) / 10 - ta.size() / 10), ta.size()));
    info($sformatf("phase %s: B took %0d request descriptors, %0.3f core cycles apart", phase,
                   t.size(), cps));
  endtask

  virtual task body();
    omr_cq            cq;
    omr_axi_lat_range lr;
    omr_qp            sq;
    real              c_base;
    real              c_slow;
    info($sformatf("64-byte Sends: %0d connections x %0d per phase, MAC always ready%s", n_qps,
                   n_sends, slow_rq ? $sformatf(", then one RQ at %0d-cycle memory", rq_lat) :
                       ""));
    push_pct        = 0;
    max_outstanding = n_sends;
    setup_eq();
    for (int i = 0; i < 2; i++) begin
      make_cq(i, 0, 12, 1'b1, cq);
      make_cq(i, 1, 12, 1'b1, cq);
    end
    connect(n_qps, int'(`OMR_MTU_1024), 1'b0, 0, 1);
    for (int i = 0; i < 2; i++)
      make_regions(i, 1, 65536, 1, 2 * n_qps * n_sends * 256 + 65536);
    env.enable();
    run_phase("base", c_base);
    if (c_base != 0.0)
      $display("MEASURE send64_core_cycles_per_send_%s %0.3f core_cycles",
               omr_tb_cfg_pkg::CFG_NAME, c_base);
    if (!slow_rq) begin
      void'(check(c_base != 0.0 && c_base <= 5.0, $sformatf(
                  "target: the responder takes a 64-byte Send every 5 cycles or less; %0.3f",
                  c_base)));
    end else begin
      sq = conns[0].qp[1];
      lr = env.node[1].mem.add_lat_range(sq.rq_base, sq.rq_base + (64'(1) << sq.rq_log) * 64,
                                         rq_lat, 0);
      run_phase("slow_rq", c_slow);
      void'(check(lr.hits > 0, "connection 0's RQ ring at B was read late"));
      if (c_base != 0.0 && c_slow != 0.0) begin
        $display("MEASURE send64_core_cycles_per_send_slow_rq_%s %0.3f core_cycles",
                 omr_tb_cfg_pkg::CFG_NAME, c_slow);
        $display("MEASURE send64_slow_rq_rate_ratio_%s %0.4f ratio", omr_tb_cfg_pkg::CFG_NAME,
                 c_base / c_slow);
        void'(check(c_base / c_slow >= 0.90, $sformatf(
                    "target: the other QPs' Send rate within 10%% of the base phase's: %0.4f",
                    c_base / c_slow)));
      end else void'(check(1'b0, "both phases measured"));
    end
    finish_e2e();
  endtask
endclass
