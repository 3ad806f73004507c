// omr_e2e_read_late_copy (+test=read_late_copy): a late copy of an answered Read, delivered
// after the requester's later Reads (Requirements, Errors: the link model duplicates and
// reorders frames, and only access violations, retry exhaustion and AXI errors end a QP;
// Transport format, Opcode sequence: a packet refused as a duplicate does not change the
// message in progress, and ACK/NAK syndrome: NAK invalid names an invalid request; Responder,
// Read requests, Window: a new Read that finds its queue at its depth tells that the requester
// has received every response of the queue's oldest Read, so a copy of that Read serves
// nobody). One connection, MTU 256 (+mtu_code, 0), RD_RESP_DEPTH and RD_REQ_DEPTH +depth (1)
// on both QPs. A posts +reads (14) Reads R0, R1, ... one after the other, each signaled, of 1
// to 3 responses in turn (length drawn within that count), each posted once the one before
// has completed at A. The link holds each READ_REQ of A until the test has seen it and
// delivers it at once; for each Rj with depth <= j < reads - 1 it then delivers a copy of the
// READ_REQ of R(j - depth), with the retransmission flag set (a resend of a requester whose
// retransmit timer fired while that Read's responses were in flight), to B's RX port, gap
// = +gap_min (0) + (+gap_max (200) - gap_min) * s / (swaps - 1) core cycles after Rj's last
// RX beat for swap s (gap 0: right behind Rj's READ_REQ, in the same delivery), so the copy
// reaches B after R(j - depth + 1) .. Rj, older than every entry the queue holds. The last
// Read has no copy behind it. Checks, besides the scoreboard's (every Read's data and CQE with status 0, every
// response B sends compared with the model, repeats included; no async event; both QPs'
// memory): B sends no NAK (the first one is reported as the first wrong frame, with the Read
// it names, and the test posts nothing more); every read response B sends carries, for its
// PSN, the bytes of B's readable region at that Read's remote address (a copy answered must
// return its Read's data); each swap reached B in that order (Rj's READ_REQ, then the copy);
// every Read's CQE came; both QPs READY at the end (context STATE). Whether each copy was
// answered, refused or dropped is printed (answered or dropped is allowed).
class omr_e2e_read_late_copy extends omr_e2e_read_base;
  int unsigned     depth;
  int unsigned     n_reads;
  int              mtu_code;
  int unsigned     gap_min;
  int unsigned     gap_max;

  omr_e2e_conn     c;
  omr_ref_msg      rd              [$];
  // READ_REQ frames A sent, first copy per PSN, and how many A sent per PSN
  omr_frame        req_by_psn[int];
  int unsigned     n_req_tx[int];
  // READ_REQs at B's RX port in arrival order: PSN, retransmission flag, first and last beat
  int unsigned     rx_psn          [$];
  bit              rx_retry        [$];
  longint unsigned rx_first        [$];
  longint unsigned rx_last         [$];
  // Swaps: the Read whose copy was delivered, the Read it followed, the gap asked for
  int unsigned     sw_old          [$];
  int unsigned     sw_new          [$];
  int unsigned     sw_gap          [$];
  // Responses B sent per Read, those after its copy was delivered, NAKs B sent
  int unsigned     n_rsp           [$];
  int unsigned     n_rsp_copy      [$];
  int unsigned     n_nak_of        [$];
  longint unsigned copy_at         [$];
  int unsigned     n_nak;
  int unsigned     n_pay_checked;
  int unsigned     n_pay_bad;

  function new(string name, omr_env env);
    super.new(name, env);
    depth    = plusarg_int("depth", 1);
    n_reads  = plusarg_int("reads", 14);
    mtu_code = plusarg_int("mtu_code", 0);
    gap_min  = plusarg_int("gap_min", 0);
    gap_max  = plusarg_int("gap_max", 200);
    if (gap_min > gap_max) begin
      error($sformatf("+gap_min=%0d above +gap_max=%0d", gap_min, gap_max));
      gap_min = gap_max;
    end
    if (depth < 1 || depth > 15) begin
      error($sformatf("+depth=%0d outside 1 .. 15", depth));
      depth = 1;
    end
    if (n_reads < depth + 2) begin
      error($sformatf("+reads=%0d: at least depth + 2 (%0d) for one swap", n_reads, depth + 2));
      n_reads = depth + 2;
    end
  endfunction

  virtual function void shape_qps(omr_e2e_conn c);
    for (int s = 0; s < 2; s++) begin
      c.qp[s].rd_resp_depth = 4'(depth);
      c.qp[s].rd_req_depth  = 4'(depth);
    end
  endfunction

  // A copy of A's READ_REQ frame f with the retransmission flag set (Transport format,
  // Transport header: flags bit 5) and the CRC trailer and UDP checksum computed again.
  static function omr_frame retry_copy(omr_frame f);
    omr_frame           g = f.copy();
    omr_pkt             p = omr_wire::parse(f.data);
    int unsigned        l4 = p.l3_off + 4 * 32'(p.ihl);
    int unsigned        th = l4 + 8;
    int unsigned        udp_end = l4 + 32'(p.udp_len);
    bit          [31:0] crc;
    bit          [31:0] ps;
    bit          [15:0] cs;
    g.data[th+`OMR_TH_FLAGS] = g.data[th+`OMR_TH_FLAGS] | 8'(1 << `OMR_THF_RETRY);
    crc                      = omr_wire::crc32(g.data, th, udp_end - `OMR_CRC_LEN - th);
    for (int i = 0; i < 4; i++) g.data[udp_end-`OMR_CRC_LEN+i] = crc[8*i+:8];
    g.data[l4+6] = 8'h00;
    g.data[l4+7] = 8'h00;
    ps = 32'(p.sip[31:16]) + 32'(p.sip[15:0]) + 32'(p.dip[31:16]) + 32'(p.dip[15:0]) +
        32'(`OMR_IPPROTO_UDP) + 32'(p.udp_len);
    cs = ~omr_wire::csum16(g.data, l4, 32'(p.udp_len), ps);
    if (cs == 16'h0000) cs = 16'hFFFF;
    g.data[l4+6] = cs[15:8];
    g.data[l4+7] = cs[7:0];
    g.note       = $sformatf("READ_REQ PSN 0x%06h again, retransmission flag set", p.psn[23:0]);
    return g;
  endfunction

  // The Read whose PSN range holds psn (-1: none).
  function int read_of(bit [23:0] psn);
    foreach (rd[i]) if (24'(psn - rd[i].first_psn) < 24'(rd[i].npkts)) return i;
    return -1;
  endfunction

  // The readable region of B that holds a Read's source (its rkey).
  function omr_mr src_region(omr_ref_msg m);
    foreach (rsrc[1][i]) if (rsrc[1][i].key() == m.wqe.rkey) return rsrc[1][i];
    return null;
  endfunction

  // A read response B sent: its payload against B's readable region at the Read's remote
  // address plus (PSN - first PSN) * MTU (the Reads' sources are never written).
  function void check_rsp(omr_pkt p, longint unsigned at);
    int           r = read_of(p.psn[23:0]);
    omr_mr        mr;
    int unsigned  k;
    int unsigned  off;
    int unsigned  n;
    int unsigned  bad = 0;
    byte unsigned exp;
    if (r < 0) begin
      error($sformatf("B sent a read response with PSN 0x%06h, of no Read of A", p.psn[23:0]));
      return;
    end
    k = 32'(24'(p.psn[23:0] - rd[r].first_psn));
    n_rsp[r]++;
    if (copy_at[r] != 0) n_rsp_copy[r]++;
    mr  = src_region(rd[r]);
    off = k * rd[r].mtu;
    n   = (rd[r].len - off < rd[r].mtu) ? rd[r].len - off : rd[r].mtu;
    if (mr == null || p.payload.size() != n) begin
      n_pay_bad++;
      error($sformatf(
            "B's read response PSN 0x%06h (Read #%0d, response %0d): %0d bytes, expected %0d",
            p.psn[23:0],
            r,
            k,
            p.payload.size(),
            n
            ));
      return;
    end
    for (int unsigned i = 0; i < n; i++) begin
      exp = env.node[1].mem.read8(mr.va2pa(rd[r].wqe.raddr + 64'(off + i)));
      if (p.payload[i] != exp) bad++;
    end
    n_pay_checked++;
    if (bad != 0) begin
      n_pay_bad++;
      error($sformatf(
            "B's read response PSN 0x%06h (Read #%0d, response %0d, cycle %0d%s): %0d of %0d bytes differ from the Read's source",
            p.psn[23:0],
            r,
            k,
            at,
            (copy_at[r] != 0) ? ", after its late copy" : "",
            bad,
            n
            ));
    end
  endfunction

  // Watches A's TX (READ_REQs), B's RX (READ_REQs in arrival order) and B's TX (responses
  // and NAKs) every core cycle.
  task watch(omr_channel#(omr_frame) a_tx, omr_channel#(omr_frame) b_rx,
             omr_channel#(omr_frame) b_tx);
    omr_frame f;
    omr_pkt   p;
    int       r;
    int       k;
    string    what;
    forever begin
      @(posedge env.core.clk);
      while (a_tx.try_get(
          f
      )) begin
        p = omr_wire::parse(f.data);
        if (!p.is_transport || p.opcode != `OMR_OPC_READ_REQ) continue;
        if (!req_by_psn.exists(int'(p.psn[23:0]))) begin
          req_by_psn[int'(p.psn[23:0])] = f.copy();
          n_req_tx[int'(p.psn[23:0])]   = 0;
        end
        n_req_tx[int'(p.psn[23:0])]++;
      end
      while (b_rx.try_get(
          f
      )) begin
        p = omr_wire::parse(f.data);
        if (!p.is_transport || p.opcode != `OMR_OPC_READ_REQ) continue;
        rx_psn.push_back(32'(p.psn[23:0]));
        rx_retry.push_back(p.th_flags[`OMR_THF_RETRY]);
        rx_first.push_back(f.first_cycle);
        rx_last.push_back(f.last_cycle);
      end
      while (b_tx.try_get(
          f
      )) begin
        p = omr_wire::parse(f.data);
        if (!p.is_transport) continue;
        if (p.opcode >= `OMR_OPC_READ_RSP_FIRST && p.opcode <= `OMR_OPC_READ_RSP_ONLY) begin
          check_rsp(p, f.first_cycle);
        end else if (p.opcode == `OMR_OPC_ACK && p.syndrome != `OMR_SYN_ACK) begin
          n_nak++;
          r = read_of(p.psn[23:0]);
          if (r >= 0) n_nak_of[r]++;
          what = (r < 0) ? "no Read of A" : $sformatf("Read #%0d", r);
          k    = -1;
          foreach (sw_old[s]) if (r >= 0 && sw_old[s] == 32'(r)) k = s;
          if (k >= 0)
            what = $sformatf(
                "%s, whose late copy was delivered after Read #%0d's READ_REQ (swap %0d, gap %0d cycles asked)",
                what,
                sw_new[k],
                k,
                sw_gap[k]
            );
          error($sformatf(
                "B sent a NAK, syndrome 0x%02h%s, PSN 0x%06h (%s) at cycle %0d",
                p.syndrome,
                (p.syndrome == `OMR_SYN_NAK_INV) ? " (NAK invalid)" : "",
                p.psn[23:0],
                what,
                f.first_cycle
                ));
        end
      end
    end
  endtask

  virtual task body();
    omr_cq cq;
    omr_wqe w;
    omr_ref_msg m;
    omr_channel #(omr_frame) a_tx = env.node[0].mac.tx_pub.subscribe({name, ".a_tx"});
    omr_channel #(omr_frame) b_tx = env.node[1].mac.tx_pub.subscribe({name, ".b_tx"});
    omr_channel #(omr_frame) b_rx = env.node[1].mac.rx_pub.subscribe({name, ".b_rx"});
    omr_frame cp;
    omr_pkt p;
    omr_pkt q;
    int gate;
    int unsigned mtu;
    int unsigned npk;
    int unsigned len;
    int unsigned n_swaps = n_reads - 1 - depth;
    int unsigned gap;
    int unsigned waited;
    int unsigned posted = 0;
    int at_new;
    int at_copy;
    string outcome;
    bit [`OMR_CTX_LINE_W-1:0] l;
    setup_eq();
    for (int i = 0; i < 2; i++) begin
      make_cq(i, 0, 12, 1'b1, cq);
      make_cq(i, 1, 12, 1'b1, cq);
    end
    connect(1, mtu_code, 1'b0, 0, 1);
    c   = conns[0];
    mtu = c.qp[0].mtu();
    for (int i = 0; i < 2; i++) begin
      make_regions(i, 1, 65536, 1, n_reads * (3 * mtu + 4 * GUARD + 64) + (1 << 16));
      make_read_regions(i, 1, 3 * mtu + 8192);
    end
    env.wd.set_note("enabling");
    env.enable();
    info($sformatf(
         "%0d Reads of 1 to 3 responses at MTU %0d, depth %0d on both QPs; %0d late copies, each after the Read %0d later, gaps %0d to %0d cycles",
         n_reads,
         mtu,
         depth,
         n_swaps,
         depth,
         gap_min,
         gap_max
         ));
    fork
      watch(a_tx, b_rx, b_tx);
    join_none

    for (int unsigned j = 0; j < n_reads && n_nak == 0 && !stall_seen; j++) begin
      npk = 1 + j % 3;
      len = rng.range((npk - 1) * mtu + 1, npk * mtu);
      w   = read_wqe(c, 0, len, 1, rng.chance(50));
      w.flags |= 8'(1 << `OMR_WQF_SIGNALED);
      post(c, 0, w, 1'b0, m);
      rd.push_back(m);
      n_rsp.push_back(0);
      n_rsp_copy.push_back(0);
      n_nak_of.push_back(0);
      copy_at.push_back(0);
      posted++;
      if (!check(
              m.npkts == npk,
              $sformatf(
                  "Read #%0d of %0d bytes takes %0d responses (%0d)", j, len, npk, m.npkts)
          ))
        break;
      // Rj's READ_REQ is held at the link until the test has seen it, then delivered.
      gate = env.link.add_gate(0, int'(c.qp[1].qid), omr_link_model::DROP_DATA, int'(m.first_psn),
                               0, 1);
      env.wd.set_note($sformatf("Read #%0d's READ_REQ at the link", j));
      ring(c, 0);
      waited = 0;
      while (env.link.gate_held(
          gate
      ) == 0 && !stall_seen) begin
        @(posedge env.core.clk);
        if (++waited > stall_cycles) stalled_now($sformatf("Read #%0d's READ_REQ from A", j));
      end
      if (stall_seen) break;
      env.link.release_gate(gate);
      if (j >= depth && j < n_reads - 1) begin
        int unsigned s = 32'(sw_old.size());
        int unsigned o = j - depth;
        gap = (n_swaps < 2) ? gap_min : gap_min + (gap_max - gap_min) * s / (n_swaps - 1);
        if (!check(
                req_by_psn.exists(
                    int'(rd[o].first_psn)
                ),
                $sformatf(
                    "Read #%0d's READ_REQ seen on A's TX port", o)
            ))
          break;
        cp = retry_copy(req_by_psn[int'(rd[o].first_psn)]);
        p  = omr_wire::parse(cp.data);
        q  = omr_wire::parse(req_by_psn[int'(rd[o].first_psn)].data);
        if (!check(
                p.is_transport && p.crc_ok && p.udp_csum_ok && p.ip_csum_ok &&
                p.th_flags[`OMR_THF_RETRY] && p.psn == q.psn && p.raddr == q.raddr &&
                p.rkey == q.rkey && p.length == q.length && p.dqpn == q.dqpn,
                $sformatf(
                    "the copy of Read #%0d's READ_REQ decodes, retransmission flag set", o)
            ))
          break;
        // The copy goes right behind Rj's READ_REQ (gap 0) or gap cycles after its last beat.
        if (gap != 0) begin
          env.wd.set_note($sformatf("Read #%0d's READ_REQ at B", j));
          waited = 0;
          while (!stall_seen && !(rx_psn.size() != 0 && rx_psn[$] == 32'(m.first_psn) &&
                                  !rx_retry[$])) begin
            @(posedge env.core.clk);
            if (++waited > stall_cycles) stalled_now($sformatf("Read #%0d's READ_REQ at B", j));
          end
          if (stall_seen) break;
          env.wait_core(gap);
        end
        copy_at[o] = env.core.cycle;
        sw_old.push_back(o);
        sw_new.push_back(j);
        sw_gap.push_back(gap);
        env.link.deliver_copy(0, cp);
        info($sformatf(
             "swap %0d: Read #%0d's READ_REQ (PSN 0x%06h) delivered, then the copy of Read #%0d's (PSN 0x%06h, %0d responses) %0d cycles later",
             s,
             j,
             m.first_psn,
             o,
             rd[o].first_psn,
             rd[o].npkts,
             gap
             ));
      end
      wait_conn_idle(c, 0, $sformatf("Read #%0d's completion at A", j));
    end
    if (n_nak != 0 && posted < n_reads)
      info($sformatf("stopped at B's first NAK: Reads #%0d .. #%0d not posted", posted, n_reads - 1
           ));
    if (n_nak == 0) drain_traffic("Reads with late copies");
    else env.wait_core(settle_cycles);

    // Each swap reached B in its order: Rj's READ_REQ, then the copy.
    foreach (sw_old[s]) begin
      at_new  = -1;
      at_copy = -1;
      if (n_nak_of[sw_old[s]] != 0) outcome = "refused";
      else if (n_rsp_copy[sw_old[s]] != 0) outcome = "answered";
      else outcome = "dropped";
      foreach (rx_psn[i]) begin
        if (at_new < 0 && rx_psn[i] == 32'(rd[sw_new[s]].first_psn) && !rx_retry[i]) at_new = i;
        if (at_copy < 0 && rx_psn[i] == 32'(rd[sw_old[s]].first_psn) && rx_retry[i]) at_copy = i;
      end
      if (check(
              at_new >= 0 && at_copy > at_new,
              $sformatf(
                  "swap %0d: B's RX port took Read #%0d's READ_REQ, then the copy of Read #%0d's",
                  s,
                  sw_new[s],
                  sw_old[s])
          ))
        info($sformatf(
             "swap %0d: the copy's first beat %0d cycles after Read #%0d's last (asked %0d); after the copy B sent %0d responses of Read #%0d and %0d NAKs naming it (%s)",
             s,
             longint'(rx_first[at_copy]) - longint'(rx_last[at_new]),
             sw_new[s],
             sw_gap[s],
             n_rsp_copy[sw_old[s]],
             sw_old[s],
             n_nak_of[sw_old[s]],
             outcome
             ));
    end
    foreach (req_by_psn[k])
      if (n_req_tx[k] > 1)
        info($sformatf(
             "A sent the READ_REQ of PSN 0x%06h %0d times (its own resend)", k, n_req_tx[k]));
    void'(check(n_nak == 0, $sformatf("B sent no NAK (%0d sent)", n_nak)));
    void'(check(
        n_pay_bad == 0,
        $sformatf(
            "every read response B sent carries its Read's bytes (%0d checked, %0d wrong)",
            n_pay_checked,
            n_pay_bad)
    ));
    foreach (rd[j])
      void'(check(
          rd[j].t_cqe != 0,
          $sformatf(
              "Read #%0d (PSN 0x%06h) answered and completed at A", j, rd[j].first_psn)
      ));
    void'(check(posted == n_reads, $sformatf("all %0d Reads posted (%0d)", n_reads, posted)));
    void'(check(
        32'(sw_old.size()) == n_swaps,
        $sformatf(
            "%0d late copies delivered (%0d)", n_swaps, sw_old.size())
    ));
    for (int s = 0; s < 2; s++) begin
      env.node[s].fw.qp_read_line(c.qp[s].qid, l);
      void'(check(
          l[`OMR_CX_STATE+:8] == `OMR_QPS_READY,
          $sformatf(
              "%s QP %0d READY at the end: STATE %0d ERR_SYN 0x%02h",
              env.node[s].label,
              c.qp[s].qid,
              l[`OMR_CX_STATE+:8],
              l[`OMR_CX_ERR_SYN+:8])
      ));
    end
    finish_e2e();
  endtask
endclass
