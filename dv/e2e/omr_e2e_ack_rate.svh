// omr_e2e_ack_rate: ACKs at the 64-byte frame rate the block sends (requirements, Targets:
// 64-byte Writes across many QPs with the MAC always ready; Requester retransmission, Latency
// and throughput: the context port and the multi-queue allow about one ACK per two cycles,
// more than that frame rate with one ACK per frame; RX parser, Drop reasons). +qps=N [64]
// connections, +writes=N [8] one-packet 64-byte signaled Writes each, all WQEs in DRAM before
// one SQ doorbell per connection, memory latency 20 cycles (+rd_lat, +wr_lat), both MAC
// directions always ready (+pace=1: both paced at the configuration's port rate instead). B's
// responder ACKs every message (ACK_EVERY 0, the ack request on each message's only packet),
// so ACKs reach A at one per data frame. Checks, beside the scoreboard's (every CQE, every
// byte): A's RX parser dropped no frame, by every reason (its DROP_r registers, read at the
// end), and passed one ACK per message (PASS_ACK); A's requester had no retransmit timeout
// and no NAK sequence (the bench's counts, checked whether or not the run is loss-free).
// Printed: A's data frame rate between the 10th and 90th percentile of their last beats
// (MEASURE ack64_core_cycles_per_frame_<config>, decides nothing) and the unit-boundary rates.
class omr_e2e_ack_rate extends omr_e2e_perf_rate;
  function new(string name, omr_env env);
    super.new(name, env);
  endfunction

  virtual task body();
    omr_cq           cq;
    omr_wqe          w;
    omr_ref_msg      m;
    omr_frame        fr                             [$];
    longint unsigned t                              [$];
    int unsigned     cnt                            [string];
    string           reasons                        [$];
    int unsigned     n_qps = plusarg_int("qps", 64);
    int unsigned     per = plusarg_int("writes", 8);
    int unsigned     lo;
    int unsigned     hi;
    int unsigned     n_drop = 0;
    real             cpf;
    if (n_qps > omr_tb_cfg_pkg::NUM_QP) n_qps = omr_tb_cfg_pkg::NUM_QP;
    info($sformatf("64-byte signaled Writes: %0d connections x %0d, an ACK for each", n_qps, per));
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
        w.flags = 8'(1 << `OMR_WQF_SIGNALED);
        post(conns[c], 0, w, 1'b0, m);
      end
    end
    env.wd.set_note("doorbells");
    foreach (conns[c]) ring(conns[c], 0);
    drain_traffic("64-byte signaled Writes");
    finish_e2e();
    // A's RX parser: no drop of any reason, one ACK per message.
    env.node[0].fw.rx_drop_counters(cnt);
    omr_fw_agent::drop_reasons(reasons);
    foreach (reasons[i]) begin
      void'(check(
          cnt[reasons[i]] == 0,
          $sformatf(
              "A's RX parser dropped %0d frames as %s (DROP_%0d), none expected",
              cnt[reasons[i]],
              reasons[i],
              i + 1)
      ));
      n_drop += cnt[reasons[i]];
    end
    void'(check(
        cnt["PASS_ACK"] == n_qps * per && n_drop == 0,
        $sformatf(
            "A's RX parser passed %0d ACK frames and dropped %0d, %0d ACKs sent by B expected",
            cnt["PASS_ACK"],
            n_drop,
            n_qps * per)
    ));
    void'(check(
        omr_retx_probe_data::a_timeouts == 0,
        $sformatf(
            "A's requester had %0d retransmit timeouts, none expected",
            omr_retx_probe_data::a_timeouts)
    ));
    void'(check(
        omr_retx_probe_data::a_nak_seqs == 0,
        $sformatf(
            "A's requester processed %0d NAK sequences, none expected",
            omr_retx_probe_data::a_nak_seqs)
    ));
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
      $display("MEASURE ack64_core_cycles_per_frame_%s %0.3f core_cycles",
               omr_tb_cfg_pkg::CFG_NAME, cpf);
      print_unit_rate(t[lo], t[hi]);
    end
  endtask
endclass
