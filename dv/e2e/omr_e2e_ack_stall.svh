// omr_e2e_ack_stall: the responder's scatter stalled by the memory model while ACKs keep
// retiring the other direction's window (requirements, Ordering: ACKs and read responses never
// wait behind request data). Eight connections, traffic both ways at once: connections 0 to 3
// carry Writes from A to B (+msgs=N each, default 3, up to two MTUs), connections 4 to 7
// larger Writes from B to A (up to eight MTUs), so B's TX carries its own request data beside
// its ACKs. B's memory model holds the write response of every burst into B's destination
// regions for +stall=N extra cycles (default 4,000, an address-range latency): B's scatter of
// A's Writes stalls. Bounds, from the specification:
//   * ACK path (Responder, Latency and throughput: the ACK leaves the tail once the packet's
//     last scatter is taken by the DMA engine, not after its write response): an A-to-B Write
//     completes at A within half the stall after its last packet (its last copy) left A, as
//     long as every scatter request the test causes at B fits the DMA engine's ring of
//     AXI_WR_OUT write requests (DMA engine, Request ring: an entry is held until the write
//     responses of its bursts). When the test's A-to-B packets outnumber that ring (boot-25g:
//     8 entries), a scatter request waits for a ring entry, so a packet's ACK may wait for
//     held write responses: for at most one round of (stall + write latency) per AXI_WR_OUT
//     scatter requests ahead of it in B's RX buffer, which holds at most RXBUF_BYTES / 256
//     frames (RX parser, 256-byte blocks). The bound is then half the stall plus
//     ceil((RXBUF_BYTES / 256) / AXI_WR_OUT) such rounds;
//   * recovery (RX parser: a frame that finds no free block is dropped as BUF_FULL, by design;
//     Requester retransmission, Retransmit timer: a queue is re-armed to now + TIMEOUT ticks on
//     each ACK or NAK that moves it, and its expiry rewinds it): every packet A sends again
//     leaves no later than TIMEOUT + 2 ticks (one tick for the wheel's slot, one for the tick
//     in progress) after the later of its previous copy and the last ACK or NAK frame of its
//     queue that reached A before it, plus the port time of the other frames A sent between.
// Checked as well: every A-to-B Write is acknowledged (its ACK seen on the link) and completes;
// B's scatter writes were actually held (the delayed range was hit); the data and CQEs
// (scoreboard). Printed: MEASURE e2e_ack_stall_ack_{mean,max} (last TX of the message to its
// ACK, core_clk cycles), the repeats, the retransmission gaps and B's RX drop counters.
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
    int unsigned      n_pkts = 0;
    int unsigned      rounds;
    longint unsigned  bound;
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
    // The ACK-path bound (header): half the stall, plus write-response rounds when the test's
    // A-to-B packets outnumber the DMA engine's write request ring.
    foreach (ab[i]) n_pkts += ab[i].npkts;
    rounds = (n_pkts > omr_tb_cfg_pkg::AXI_WR_OUT) ?
        ((omr_tb_cfg_pkg::RXBUF_BYTES / 256) + omr_tb_cfg_pkg::AXI_WR_OUT - 1) /
        omr_tb_cfg_pkg::AXI_WR_OUT : 0;
    bound = 64'(stall / 2) + 64'(rounds) * 64'(stall + env.node[1].mem.wr_lat);
    info($sformatf(
         "%0d A-to-B data packets, write request ring %0d: completion bound %0d cycles after the last packet",
         n_pkts, omr_tb_cfg_pkg::AXI_WR_OUT, bound));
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
          ab[i].t_cqe - ab[i].t_tx_last < bound,
          $sformatf(
              "%s: completed %0d cycles after its last packet, bound %0d (B's scatter held %0d, %0d write-response rounds)",
              ab[i].convert2string(),
              ab[i].t_cqe - ab[i].t_tx_last,
              bound,
              stall,
              rounds)
      ));
    end
    check_resends();
    foreach (lr[i]) hits += lr[i].hits;
    $display("MEASURE e2e_ack_stall_ack_mean %0.1f core_cycles (%0d Writes A to B)",
             (ab.size() == 0) ? 0.0 : real'(sum) / real'(ab.size()), ab.size());
    $display("MEASURE e2e_ack_stall_ack_max %0d core_cycles", mx);
    void'(check(hits > 0, "no scatter write reached B's delayed destination regions"));
  endtask

  // Recovery bound (header): each packet A sends again on an A-to-B connection leaves within
  // TIMEOUT + 2 ticks of the later of its previous copy and the last ACK or NAK of its queue
  // that reached A before it, plus the port time of A's other frames in between.
  task check_resends();
    omr_frame        fa   [$];
    omr_frame        ra   [$];
    omr_pkt          p;
    omr_pkt          q;
    longint unsigned last_copy[string];
    longint unsigned ref_t;
    longint unsigned busy;
    longint unsigned lim;
    int unsigned     n_rep = 0;
    longint unsigned worst = 0;
    int unsigned     cnt  [string];
    string           k;
    string           line = "";
    drain(tx[0], fa);
    drain(rx[0], ra);
    foreach (fa[i]) begin
      int c = -1;
      p = omr_wire::parse(fa[i].data);
      if (!p.is_transport || p.opcode == `OMR_OPC_ACK) continue;
      for (int unsigned j = 0; j < 4; j++) if (p.dqpn == 32'(conns[j].qp[1].qid)) c = int'(j);
      if (c < 0) continue;
      k = $sformatf("%0d/%06h", p.dqpn, p.psn[23:0]);
      if (last_copy.exists(k)) begin
        ref_t = last_copy[k];
        foreach (ra[j]) begin
          q = omr_wire::parse(ra[j].data);
          if (q.is_transport && q.opcode == `OMR_OPC_ACK && q.dqpn == 32'(conns[c].qp[0].qid) &&
              ra[j].last_cycle < fa[i].first_cycle && ra[j].last_cycle > ref_t)
            ref_t = ra[j].last_cycle;
        end
        busy = 0;
        foreach (fa[j])
        if (fa[j].first_cycle > ref_t && fa[j].first_cycle < fa[i].first_cycle)
          busy += fa[j].last_cycle - fa[j].first_cycle + 1;
        lim = 64'(conns[c].qp[0].timeout + 2) * 64'(env.node[0].fw.tick) + busy;
        n_rep++;
        if (fa[i].first_cycle - ref_t > worst) worst = fa[i].first_cycle - ref_t;
        void'(check(
            fa[i].first_cycle - ref_t <= lim,
            $sformatf(
                "A resent QPN %0d PSN 0x%06h %0d cycles after its previous copy or its queue's last ACK (bound %0d: TIMEOUT + 2 ticks and %0d cycles of other frames)",
                p.dqpn, p.psn[23:0], fa[i].first_cycle - ref_t, lim, busy)
        ));
      end
      last_copy[k] = fa[i].last_cycle;
    end
    env.node[1].fw.rx_drop_counters(cnt);
    foreach (cnt[r]) if (cnt[r] != 0) line = {line, $sformatf(" %s %0d", r, cnt[r])};
    info($sformatf("A resent %0d packets of A-to-B Writes, at most %0d cycles after the previous copy or the last ACK; B's RX parser:%s",
                   n_rep, worst, line));
  endtask
endclass
