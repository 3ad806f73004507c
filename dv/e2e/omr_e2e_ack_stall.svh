// omr_e2e_ack_stall: the responder's scatter stalled by the memory model while ACKs keep
// retiring the other direction's window (requirements, Ordering: ACKs and read responses never
// wait behind request data). Eight connections, traffic both ways at once: connections 0 to 3
// carry Writes from A to B (+msgs=N each, default 3, up to two MTUs), connections 4 to 7
// larger Writes from B to A (up to eight MTUs), so B's TX carries its own request data beside
// its ACKs. B's memory model holds the write response of every burst into B's destination
// regions for +stall=N extra cycles (default 4,000, an address-range latency): B's scatter of
// A's Writes stalls. Checked, besides the scoreboard's data and CQE checks: every A-to-B Write
// is acknowledged (its ACK seen on the link) and completes at A within half the stall after its
// last packet left A, so neither B's ACK nor A's completion waited for B's scatter; and B's
// scatter writes were actually held (the delayed range was hit). Printed: MEASURE
// e2e_ack_stall_ack_{mean,max} (last TX of the message to its ACK, core_clk cycles).
class omr_e2e_ack_stall extends omr_e2e_base;
  function new(string name, omr_env env);
    super.new(name, env);
  endfunction

  virtual task body();
    omr_cq            cq;
    omr_wqe           w;
    omr_ref_msg       m;
    omr_ref_msg       ab                                 [$];
    omr_axi_lat_range lr                                 [$];
    int unsigned      stall = plusarg_int("stall", 4000);
    int unsigned      msgs = plusarg_int("msgs", 3);
    longint unsigned  sum;
    longint unsigned  mx;
    int unsigned      hits;
    info($sformatf("responder scatter held %0d cycles, traffic both ways", stall));
    max_outstanding = msgs;
    push_pct        = 0;
    setup_eq();
    for (int i = 0; i < 2; i++) begin
      make_cq(i, 0, 12, 1'b1, cq);
      make_cq(i, 1, 12, 1'b1, cq);
    end
    connect(8, int'(`OMR_MTU_1024), 1'b0, 0, 1);
    for (int i = 0; i < 2; i++) make_regions(i, 2, 65536, 2, 1 << 20);
    foreach (dst[1][r]) begin
      lr.push_back(env.node[1].mem.add_lat_range(
                   dst[1][r].pa, dst[1][r].pa + dst[1][r].len, 0, stall));
    end
    // Write responses across IDs in any order, so that only the delayed bursts wait.
    env.node[1].mem.wr_reorder = 1'b1;
    env.enable();
    for (int unsigned k = 0; k < msgs; k++) begin
      for (int unsigned c = 0; c < 8; c++) begin
        int          d = (c < 4) ? 0 : 1;
        int unsigned mtu = conns[c].qp[d].mtu();
        w = write_wqe(
            conns[c],
            d,
            1'b0,
            (d == 0) ? rng.range(
                1, 2 * mtu
            ) : rng.range(
                4 * mtu, 8 * mtu
            ),
            rng.range(
                1, 3
            ),
            1'b1
        );
        post(conns[c], d, w, 1'b0, m);
        if (d == 0) ab.push_back(m);
      end
    end
    for (int unsigned c = 0; c < 8; c++) ring(conns[c], (c < 4) ? 0 : 1);
    drain_traffic("ACKs under a stalled scatter");
    finish_e2e();
    sum = 0;
    mx  = 0;
    foreach (ab[i]) begin
      longint unsigned l;
      if (!check(
              ab[i].t_ack != 0 && ab[i].t_cqe != 0 && ab[i].t_tx_last != 0,
              $sformatf(
                  "%s: ACK or completion not seen", ab[i].convert2string())
          )) begin
        continue;
      end
      l = ab[i].t_ack - ab[i].t_tx_last;
      sum += l;
      if (l > mx) mx = l;
      void'(check(
          2 * (ab[i].t_cqe - ab[i].t_tx_last) < 64'(stall),
          $sformatf(
              "%s: completed %0d cycles after its last packet, with B's scatter held %0d",
              ab[i].convert2string(),
              ab[i].t_cqe - ab[i].t_tx_last,
              stall)
      ));
    end
    foreach (lr[i]) hits += lr[i].hits;
    $display("MEASURE e2e_ack_stall_ack_mean %0.1f core_cycles (%0d Writes A to B)",
             (ab.size() == 0) ? 0.0 : real'(sum) / real'(ab.size()), ab.size());
    $display("MEASURE e2e_ack_stall_ack_max %0d core_cycles", mx);
    void'(check(hits > 0, "no scatter write reached B's delayed destination regions"));
  endtask
endclass
