// omr_e2e_read_nak_order: a NAK at the tail of a queue must not overtake that queue's read
// responses (+test=read_nak_order). Responder chapter, Read requests (Table, Reason: per-queue
// order of the responder's answers; a NAK of PSN n tells the requester that every PSN before n
// is done, Transport format, ACK/NAK syndrome). On connection 0, after two good Writes
// (completed): a Read R1 of +rsp_pkts (16) MTUs from a B region whose data reads B's memory
// model delays by +hold (1,500) cycles, so that R1's responses are still being generated when
// the next packet arrives; right behind it, rung with it, a packet the responder refuses at its
// tail (+mode):
//   read   a Read R2 of one response whose last byte lies past its region (refused at
//          acceptance by the Access check: NAK access with R2's PSN);
//   write  a one-packet Write whose rkey has a wrong tag (NAK access with its PSN),
// then two Writes behind it (flushed). Background traffic runs on connections 1 .. qps-1.
// Checks, besides the model's (R1 completes with its data, the refused WQE with
// OMR_ERR_REM_ACC, the two behind it flushed, both QPs to ERROR with their events):
//   * order at A's RX port: B's NAK access for the refused PSN arrives after the first copy of
//     every read response of R1 (each of R1's PSNs); the first response of R1 that had not
//     arrived when the NAK did is reported;
//   * exactly one NAK access for the connection, naming the refused PSN;
//   * the hold acted (B's reads of R1's source were delayed).
class omr_e2e_read_nak_order extends omr_e2e_fault_base;
  string       mode;
  int unsigned rsp_pkts;
  int unsigned hold;

  function new(string name, omr_env env);
    super.new(name, env);
    mode     = plusarg_str("mode", "read");
    rsp_pkts = plusarg_int("rsp_pkts", 16);
    hold     = plusarg_int("hold", 1500);
    if (rsp_pkts < 2) rsp_pkts = 2;
  endfunction

  virtual task body();
    omr_e2e_conn        c;
    omr_wqe             w;
    omr_ref_msg         r1;
    omr_ref_msg         bad;
    omr_mr              hmr;
    omr_mr              mr;
    omr_mr              dmr;
    omr_axi_lat_range   lr;
    byte unsigned       b                                     [$];
    omr_fw_agent        fb = env.node[1].fw;
    int unsigned        mtu;
    int unsigned        n;
    bit          [63:0] va;
    info($sformatf("NAK order behind a Read of %0d responses (%s refused), %0d connections",
                   rsp_pkts, mode, n_qps));
    setup_all();
    c   = conns[0];
    mtu = c.qp[0].mtu();
    // R1's source: a readable region of B whose data reads are delayed.
    va  = 64'h0000_6B00_0000_0000 + 64'(rng.range(0, 4095));
    hmr = fb.register_region(va, 64'(rsp_pkts * mtu + 4096), pd,
                             8'((1 << `OMR_KR_LOCAL_READ) | (1 << `OMR_KR_REMOTE_READ)));
    fill_random(1, hmr, hmr.va, rsp_pkts * mtu + 4096, b);
    model.track_pa(1, hmr.pa, rsp_pkts * mtu + 4096, "source of the held Read");
    lr = env.node[1].mem.add_lat_range(hmr.pa, hmr.pa + hmr.len, hold, 0);
    fork
      background();
      begin
        good_msgs(c, 2, "connection 0: good Writes before the Read");
        env.wd.set_note("connection 0: the held Read and the refused packet");
        // R1
        w       = new_wqe(`OMR_WOP_READ);
        w.flags = 8'(1 << `OMR_WQF_SIGNALED);
        w.raddr = hmr.va + 64'(rng.range(0, 4095));
        w.rkey  = hmr.key();
        add_read_sges(w, 0, rsp_pkts * mtu - rng.range(0, mtu - 1), 2, 1'b1);
        post(c, 0, w, 1'b0, r1);
        // The refused packet
        n = (mtu > 760) ? 700 : mtu - 60;
        if (mode == "write") begin
          w       = new_wqe(`OMR_WOP_WRITE);
          w.flags = 8'(1 << `OMR_WQF_SIGNALED);
          w.raddr = dst_area(1, n, 1'b0, dmr);
          w.rkey  = {dmr.key() [31:8], dmr.key() [7:0] ^ 8'h5A};
          add_src_sges(w, 0, n, 1, 1'b0);
        end else begin
          if (mode != "read") error({"+mode: unknown mode ", mode});
          va = 64'h0000_6C00_0000_0000 + 64'(rng.range(0, 4095));
          mr = fb.register_region(va, 64'(n - 100), pd, 8'(1 << `OMR_KR_REMOTE_READ));
          fill_random(1, mr, mr.va, n - 100, b);
          model.track_pa(1, mr.pa, n - 100, "source of the refused Read");
          w       = new_wqe(`OMR_WOP_READ);
          w.flags = 8'(1 << `OMR_WQF_SIGNALED);
          w.raddr = mr.va;
          w.rkey  = mr.key();
          add_read_sges(w, 0, n, 1, 1'b1);
        end
        post(c, 0, w, 1'b0, bad);
        flushed_msgs(c, 2);
        ring(c, 0);
        info($sformatf("held Read %s; refused %s", r1.convert2string(), bad.convert2string()));
      end
    join
    drain_traffic("NAK order behind a Read");
    finish_e2e();
    check_order(c, r1, bad);
    void'(check(lr.hits > 0, "B's reads of the held Read's source were not delayed"));
  endtask

  // A's RX frames of connection 0: the first arrival of each of R1's response PSNs against
  // the NAK access of the refused packet's PSN.
  function void check_order(omr_e2e_conn c, omr_ref_msg r1, omr_ref_msg bad);
    omr_frame        ra      [$];
    omr_pkt          p;
    longint unsigned got     [bit [23:0]];
    longint unsigned t_nak = 0;
    int unsigned     n_nak = 0;
    int unsigned     n_late = 0;
    bit        [23:0] first_late;
    drain(rx[0], ra);
    foreach (ra[i]) begin
      p = omr_wire::parse(ra[i].data);
      if (!p.is_transport || p.dqpn != 32'(c.qp[0].qid)) continue;
      if (p.opcode == `OMR_OPC_ACK) begin
        if (p.syndrome == `OMR_SYN_NAK_ACC) begin
          n_nak++;
          if (t_nak == 0 && p.psn[23:0] == bad.first_psn) t_nak = ra[i].last_cycle;
          info($sformatf("A receives NAK access PSN 0x%06h at %0d", p.psn[23:0],
                         ra[i].last_cycle));
        end
      end else if (!got.exists(p.psn[23:0])) begin
        got[p.psn[23:0]] = ra[i].last_cycle;
      end
    end
    if (!check(t_nak != 0 && n_nak == 1,
               $sformatf("one NAK access for the refused PSN 0x%06h (%0d NAK access frames)",
                         bad.first_psn, n_nak)))
      return;
    for (int unsigned k = 0; k < r1.npkts; k++) begin
      bit [23:0] s = 24'(r1.first_psn + 24'(k));
      if (!got.exists(s) || got[s] > t_nak) begin
        if (n_late == 0) first_late = s;
        n_late++;
      end
    end
    void'(check(
        n_late == 0,
        $sformatf(
            {"the NAK access of PSN 0x%06h reached A at cycle %0d before %0d of the %0d read ",
             "responses of the Read before it (first: PSN 0x%06h, %s)"},
            bad.first_psn,
            t_nak,
            n_late,
            r1.npkts,
            first_late,
            got.exists(first_late) ? $sformatf("arrived at %0d", got[first_late]) :
                "never arrived")
    ));
  endfunction
endclass
