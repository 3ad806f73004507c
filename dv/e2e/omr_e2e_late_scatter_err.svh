// omr_e2e_late_scatter_err: an error response on the last scatter write of a message, returned
// as late as the test allows (requirements, Ordering: a CQE is written only after all of its
// message's payload writes have their write responses). One connection. B posts three receive
// WQEs; A sends a Send of three MTUs into the first. B's memory model answers the write of the
// message's last 16 placed bytes with SLVERR, its write response +late cycles late (default
// 4,000: an address-range latency). The reference model does not predict scatter errors, so
// this test leaves B's RQ CQ and A's SQ CQ unpolled by the scoreboard and does not run the
// scoreboard's end-of-traffic comparisons (memory images, CQ rings and event rings, which
// would compare with a successful placement); the scoreboard's frame checks during traffic
// still run. It checks B's RQ CQ itself:
//   - the first CQE is the first receive WQE's, with status OMR_ERR_AXI_SCATTER: never a
//     success CQE first (requirements, Errors: the QP goes to the error state and its WQEs are
//     flushed with error CQEs);
//   - it was written after the errored write's response was sent;
//   - the next two CQEs are the other receive WQEs', each with status OMR_ERR_FLUSH;
//   - no fourth CQE comes within 2,000 cycles.
class omr_e2e_late_scatter_err extends omr_e2e_base;
  localparam int unsigned ERR_BYTES = 16;

  function new(string name, omr_env env);
    super.new(name, env);
  endfunction

  // Reads CQE k of cq on node `node` if its phase is that of the ring's first pass.
  function bit read_cqe(int node, omr_cq cq, int unsigned k, output bit [63:0] wrid,
                        output bit [7:0] status, output bit [23:0] qpn);
    omr_axi_mem      mem = env.node[node].mem;
    longint unsigned a = cq.entry_addr(k);
    if (mem.read8(a + `OMR_CQE_PHASE_BYTE) >> 7 != 1) return 1'b0;
    wrid   = mem.read64(a + `OMR_CQE_WRID);
    status = mem.read8(a + `OMR_CQE_STATUS);
    qpn    = 24'(mem.read32(a + `OMR_CQE_QPN));
    return 1'b1;
  endfunction

  virtual task body();
    omr_cq                              cq_a;
    omr_cq                              cq_b;
    omr_cq                              cq;
    omr_e2e_conn                        c;
    omr_wqe                             w;
    omr_ref_msg                         m;
    omr_axi_lat_range                   lr;
    omr_channel #(omr_axi_burst)        wr_ch;
    omr_axi_burst                       bb;
    omr_axi_burst                       err_bursts                       [$];
    bit                          [63:0] rwrid                            [$];
    int unsigned                        late = plusarg_int("late", 4000);
    int unsigned                        mtu;
    longint unsigned                    lo;
    longint unsigned                    t_b;
    longint unsigned                    t_cqe                            [3];
    int unsigned                        waited;
    bit                          [63:0] wrid;
    bit                          [ 7:0] status;
    bit                          [23:0] qpn;
    info($sformatf("SLVERR on the last scatter write of a Send, its response %0d cycles late", late
         ));
    // Event rings known to the scoreboard (its write checks); their contents are not compared.
    setup_eq();
    make_cq(0, 0, 8, 1'b0, cq_a);
    make_cq(0, 1, 8, 1'b1, cq);
    make_cq(1, 0, 8, 1'b1, cq);
    make_cq(1, 1, 8, 1'b0, cq_b);
    connect(1, int'(`OMR_MTU_1024), 1'b0, 0, 1);
    c = conns[0];
    for (int i = 0; i < 2; i++) make_regions(i, 2, 65536, 2, 1 << 20);
    env.enable();
    mtu = c.qp[0].mtu();
    for (int k = 0; k < 3; k++) begin
      post_recv_for(c, 1, 3 * mtu, 2, 1'b1);
      rwrid.push_back(c.recvs[1][c.recvs[1].size()-1].wqe.wrid);
    end
    ring_rq(c, 1);
    w       = send_wqe(c, 0, 1'b0, 3 * mtu, 2, 1'b1);
    w.flags = 8'(1 << `OMR_WQF_SIGNALED);
    post(c, 0, w, 1'b0, m);
    // The message's last ERR_BYTES placed bytes, from the model's placement of it.
    if (!check(
            m.dst_pa.size() != 0 && m.dst_n[m.dst_n.size()-1] >= ERR_BYTES,
            "the model placed no payload for the Send"
        )) begin
      return;
    end
    lo = m.dst_pa[m.dst_pa.size()-1] + 64'(m.dst_n[m.dst_n.size()-1] - ERR_BYTES);
    void'(env.node[1].mem.add_err_range(lo, lo + 64'(ERR_BYTES), `OMR_AXI_RESP_SLVERR, 1'b0, 1'b1));
    lr    = env.node[1].mem.add_lat_range(lo, lo + 64'(ERR_BYTES), 0, late);
    wr_ch = env.node[1].mem.wr_pub.subscribe("late_scatter_err");
    ring(c, 0);
    // B's RQ CQ, polled here.
    waited = 0;
    for (int k = 0; k < 3; k++) begin
      t_cqe[k] = 0;
      env.wd.set_note($sformatf("CQE %0d on B's RQ CQ", k));
      while (!read_cqe(
          1, cq_b, k, wrid, status, qpn
      ) && waited < late + 50000) begin
        @(posedge env.core.clk);
        waited++;
        while (wr_ch.try_get(
            bb
        ))
        if (bb.addr < lo + 64'(ERR_BYTES) && bb.addr + bb.total_bytes() > lo)
          err_bursts.push_back(bb);
      end
      if (!check(
              read_cqe(
                  1, cq_b, k, wrid, status, qpn
              ),
              $sformatf(
                  "B's RQ CQE %0d never came (%0d cycles)", k, waited)
          )) begin
        break;
      end
      t_cqe[k] = env.core.cycle;
      info($sformatf(
           "B RQ CQE %0d: wrid %h status %02h qpn %0d at cycle %0d", k, wrid, status, qpn, t_cqe[k]
           ));
      void'(check(
          wrid == rwrid[k],
          $sformatf(
              "B's RQ CQE %0d names wrid %h, expected the receive WQE %h", k, wrid, rwrid[k])
      ));
      void'(check(qpn == 24'(c.qp[1].qid), $sformatf("B's RQ CQE %0d names QPN %0d", k, qpn)));
      if (k == 0) begin
        void'(check(
            status == `OMR_ERR_AXI_SCATTER,
            $sformatf(
                "the Send's receive CQE has status %02h, expected OMR_ERR_AXI_SCATTER", status)
        ));
      end else begin
        void'(check(
            status == `OMR_ERR_FLUSH,
            $sformatf(
                "receive CQE %0d has status %02h, expected OMR_ERR_FLUSH", k, status)
        ));
      end
    end
    env.wait_core(2000);
    void'(check(!read_cqe(1, cq_b, 3, wrid, status, qpn), "a fourth CQE on B's RQ CQ"));
    void'(check(
        err_bursts.size() != 0 && lr.hits != 0, "no write burst touched the errored bytes"
    ));
    t_b = 0;
    foreach (err_bursts[i]) begin
      if (err_bursts[i].done_cycle == 0 || err_bursts[i].done_cycle > t_b)
        t_b = (err_bursts[i].done_cycle == 0) ? 64'hFFFF_FFFF_FFFF : err_bursts[i].done_cycle;
    end
    info($sformatf("errored write's response sent at cycle %0d (ready from %0d)", t_b, lr.last_ready
         ));
    void'(check(
        t_cqe[0] != 0 && t_cqe[0] > t_b,
        $sformatf(
            "the Send's receive CQE was seen at cycle %0d, before its last write's response (%0d)",
            t_cqe[0],
            t_b)
    ));
    if (read_cqe(0, cq_a, 0, wrid, status, qpn)) begin
      info($sformatf(
           "A's SQ CQE for the Send: status %02h (not checked: the ACK does not wait for %s",
           status,
           "the responder's scatter writes)"
           ));
    end
    // The model's prediction (a successful placement) is not compared; see the header.
    sb.finished = 1'b1;
  endtask
endclass
