// omr_e2e_send_base: shared by the tests of the responder's Send path (omr_e2e_send_iso,
// _send_order, _send_mix, _send_fault). On top of omr_e2e_base it has:
//   ack_place_mon   every ACK or NAK frame that reaches A's RX port for a watched connection
//                   (its PSN acknowledged for an ACK, the one before it for a NAK or RNR
//                   NAK): the acknowledged PSN never moves back; a packet placed through a
//                   receive WQE (any packet of a Send, the last of a Write with immediate)
//                   is covered only once that WQE was read from B's memory (Responder,
//                   Placement; Failures and ordering: ACKs leave in packet order, after every
//                   earlier packet's fate is known); and every packet it covers has its
//                   payload in B's memory within place_allowance cycles (the ACK leaves once
//                   the last scatter is taken, not once it is written);
//   cqe_write_mon   the core cycle each CQE of a CQ was written into the ring (B's memory
//                   write bursts), by QPN and WQE index;
//   cqe_mon         every CQE the scoreboard polls, by QPN, in poll order;
//   send_latency    per message at B: last RX beat of the first copy of its last packet to
//                   B's first ACK frame that covers it, and to its receive CQE's write;
//   stats           worst, mean and percentiles of a list of latencies;
//   set_rq_thresh   the descriptor cache's RQ_THRESH (Descriptor cache, Registers).
// A message is watched from its post (post_w); the scoreboard and the reference model check
// every CQE and byte as in every end-to-end test.
virtual class omr_e2e_send_base extends omr_e2e_base;
  // RQ cell slots (Descriptor cache, Parameters and ports: RQ_CELLS x RQ_SLOTS, 4 slots in
  // both configurations; the cells are DESC_CELLS)
  localparam int unsigned RQ_SLOTS = 4;

  // Messages posted through post_w, per connection index, in SQ order.
  omr_ref_msg            wmsgs          [int unsigned] [$];
  // Packets of wmsgs already found placed by ack_place_mon, per message id.
  int unsigned           n_checked_pkts [longint unsigned];
  int unsigned           n_ack_checked;
  int unsigned           n_ack_bad;
  int unsigned           n_placed_ok;
  int unsigned           n_wqe_ok;
  // Messages whose receive WQE read ack_place_mon has checked, by id.
  bit                    wqe_checked    [longint unsigned];
  // CQE write cycles: key "qpn/wqe_idx" -> first cycle the entry was written.
  longint unsigned       cqe_wr_cycle   [string];
  // CQEs polled by the scoreboard, by QPN.
  omr_cqe                polled         [int unsigned] [$];
  omr_channel #(omr_cqe) cqe_ch;

  function new(string name, omr_env env);
    super.new(name, env);
  endfunction

  static function string cqe_key(int unsigned qpn, bit [15:0] idx);
    return $sformatf("%0d/%0d", qpn, idx);
  endfunction

  // post with the message kept for the ACK monitor.
  task post_w(omr_e2e_conn c, omr_wqe w, output omr_ref_msg m);
    post(c, 0, w, 1'b0, m);
    wmsgs[c.index].push_back(m);
  endtask

  task set_rq_thresh(int node, int unsigned v);
    env.node[node].fw.wr(`OMR_RB_DESC | 24'h004, 32'(v));
  endtask

  // A receive WQE on side s of connection c with SGEs of the given lengths (0 allowed: an SGE
  // of 0 bytes overlaps no payload byte, so nothing is placed through it; Responder,
  // Placement), each non-empty one a tracked destination area, an empty one the start of a
  // destination region with its key; posted to the agent and the model, not rung.
  task post_recv_sges(omr_e2e_conn c, int s, int unsigned lens[$], bit unaligned);
    omr_wqe             w = new_wqe(`OMR_WOP_RECV);
    omr_mr              mr;
    bit          [63:0] va;
    bit          [15:0] idx;
    omr_ref_qp          rq;
    foreach (lens[i]) begin
      if (lens[i] == 0) begin
        mr = dst[s][rng.range(0, dst[s].size() - 1)];
        w.add_sge(mr.va, 0, mr.key());
      end else begin
        va = dst_area(s, lens[i], unaligned, mr);
        w.add_sge(va, lens[i], mr.key());
      end
    end
    w.flags = 8'h00;
    env.node[s].fw.post_recv(c.qp[s], w, idx);
    model.post_recv(s, c.qp[s], w, idx);
    rq = model.find_qp(s, c.qp[s].qid);
    if (rq != null && rq.rq.size() != 0) c.recvs[s].push_back(rq.rq[rq.rq.size()-1]);
  endtask

  // ---------------------------------------------------------------------------------------
  // Monitors (started with fork ... join_none by the test)
  // ---------------------------------------------------------------------------------------
  // Packet k of m in B's memory: every payload byte at the physical address the model placed
  // it at (the model's runs, in message order). Returns the first wrong offset, or -1.
  function int pkt_missing(omr_ref_msg m, int unsigned k);
    int unsigned     lo = k * m.mtu;
    int unsigned     hi = lo + m.pkt_len(k);
    int unsigned     o = 0;
    longint unsigned pa;
    foreach (m.dst_pa[r]) begin
      for (int unsigned j = 0; j < m.dst_n[r]; j++) begin
        if (o >= lo && o < hi) begin
          pa = m.dst_pa[r] + 64'(j);
          if (env.node[m.peer].mem.read8(pa) != m.data[o]) return int'(o);
        end
        o++;
        if (o >= hi) return -1;
      end
    end
    return (o >= hi) ? -1 : int'(o);
  endfunction

  // The cycles after an ACK reaches A within which the payload of a packet it acknowledges
  // must be in B's memory: the ACK leaves the responder once the packet's last scatter is
  // taken by the DMA engine, not after its write (Responder, ACK coalescing), so the data may
  // still be on its way; allowed: the packet's beats twice over at one per cycle, plus 256
  // cycles for the DMA engine's queue (an eighth of the 2,000-cycle refills the Send tests
  // use, so a packet acknowledged before its receive WQE was read is still caught).
  function int unsigned place_allowance(int unsigned n);
    return 256 + 2 * ((n + omr_tb_cfg_pkg::DATA_W / 8 - 1) / (omr_tb_cfg_pkg::DATA_W / 8));
  endfunction

  // The first cycle a read burst of B's memory covering address a had returned its last beat
  // (0: none yet).
  function longint unsigned read_done(longint unsigned a);
    longint unsigned t = 0;
    foreach (b_reads[i]) begin
      if (b_reads[i].done_cycle != 0 && a >= b_reads[i].addr &&
          a < b_reads[i].addr + b_reads[i].total_bytes() && (t == 0 || b_reads[i].done_cycle < t))
        t = b_reads[i].done_cycle;
    end
    return t;
  endfunction

  // B's memory read bursts (kept for read_done).
  omr_axi_burst b_reads[$];

  task b_read_mon();
    omr_channel #(omr_axi_burst) ch = env.node[1].mem.rd_pub.subscribe({name, ".brd"});
    omr_axi_burst                b;
    forever begin
      ch.get(b);
      b_reads.push_back(b);
    end
  endtask

  // The payload check of packet k of m, wait cycles after the ACK that first covered it.
  task place_check_later(int unsigned ci, omr_ref_msg m, int unsigned k, int unsigned wait_cyc,
                         string ack);
    int bad;
    env.wait_core(wait_cyc);
    bad = pkt_missing(m, k);
    if (bad >= 0) begin
      n_ack_bad++;
      void'(check(1'b0, $sformatf(
                  "connection %0d: %s acknowledged packet PSN 0x%06h of %s, whose byte %0d was still not in B's memory %0d cycles later",
                  ci, ack, m.first_psn + 24'(k), m.convert2string(), bad, wait_cyc)));
    end else n_placed_ok++;
  endtask

  task ack_place_mon(omr_e2e_conn conns_w[$]);
    omr_channel #(omr_frame) ch = env.node[0].mac.rx_pub.subscribe({name, ".ackmon"});
    omr_frame                f;
    omr_pkt                  p;
    bit               [23:0] cov;
    bit               [23:0] last_cov[int unsigned];
    int unsigned             ci;
    omr_e2e_conn             cn;
    bit                      found;
    string                   ack;
    longint unsigned         rd;
    fork
      b_read_mon();
    join_none
    forever begin
      ch.get(f);
      p = omr_wire::parse(f.data);
      if (!p.is_transport || p.opcode != `OMR_OPC_ACK) continue;
      found = 1'b0;
      foreach (conns_w[i]) begin
        if (p.dqpn == 32'(conns_w[i].qp[0].qid)) begin
          cn    = conns_w[i];
          ci    = conns_w[i].index;
          found = 1'b1;
        end
      end
      if (!found || !wmsgs.exists(ci)) continue;
      cov = (p.syndrome == `OMR_SYN_ACK) ? p.psn[23:0] : 24'(p.psn[23:0] - 24'd1);
      ack = $sformatf("the ACK frame (syndrome 0x%02h PSN 0x%06h) that reached A at cycle %0d",
                      p.syndrome, p.psn[23:0], f.last_cycle);
      n_ack_checked++;
      if (last_cov.exists(ci) && omr_ref_psn::is_before(cov, last_cov[ci])) begin
        n_ack_bad++;
        void'(check(1'b0, $sformatf(
                    "connection %0d: %s acknowledges up to 0x%06h, before the 0x%06h acknowledged earlier",
                    ci, ack, cov, last_cov[ci])));
      end
      if (!last_cov.exists(ci) || omr_ref_psn::is_before(last_cov[ci], cov)) last_cov[ci] = cov;
      foreach (wmsgs[ci][j]) begin
        omr_ref_msg  m = wmsgs[ci][j];
        int unsigned done_k;
        if (omr_ref_psn::is_before(cov, m.first_psn)) break;
        if (!n_checked_pkts.exists(m.id)) n_checked_pkts[m.id] = 0;
        done_k = n_checked_pkts[m.id];
        if (done_k >= m.placed_pkts) continue;
        // A WQE-consuming message: its receive WQE's control block must have been read from
        // B's memory before an ACK covers a packet placed through it (every packet of a Send;
        // the last of a Write with immediate, the one that reads the WQE): its placement and
        // its fate depend on the WQE (Responder, Placement and Failures and ordering).
        if (m.rwqe != null && !wqe_checked.exists(m.id) &&
            omr_ref_psn::not_after(24'(m.first_psn + 24'(m.is_send() ? 0 : m.npkts - 1)), cov))
        begin
          wqe_checked[m.id] = 1'b1;
          rd = read_done(cn.qp[1].rq_block_addr(m.rwqe.rq_idx));
          if (rd == 0 || rd > f.last_cycle) begin
            n_ack_bad++;
            void'(check(1'b0, $sformatf(
                        "connection %0d: %s acknowledges %s before its receive WQE (RQ index %0d) was read from B's memory (%0s)",
                        ci, ack, m.convert2string(), m.rwqe.rq_idx,
                        (rd == 0) ? "not read yet" : $sformatf("read at %0d", rd))));
          end else n_wqe_ok++;
        end
        // Packets the model has placed (a refused packet and those after it are not).
        for (int unsigned k = done_k; k < m.placed_pkts; k++) begin
          automatic omr_ref_msg  am = m;
          automatic int unsigned ak = k;
          automatic int unsigned aci = ci;
          automatic string       aack = ack;
          if (!omr_ref_psn::not_after(24'(m.first_psn + 24'(k)), cov)) break;
          fork
            place_check_later(aci, am, ak, place_allowance(am.pkt_len(ak)), aack);
          join_none
          n_checked_pkts[m.id] = k + 1;
        end
      end
    end
  endtask

  // The end of test summary of ack_place_mon: ACKs and packets checked, none wrong.
  function void ack_place_summary();
    int unsigned n = 0;
    foreach (n_checked_pkts[i]) n += n_checked_pkts[i];
    info($sformatf(
         "ACK monitor: %0d ACK frames at A, %0d packets acknowledged (%0d found placed in time), %0d receive WQEs read before their first ACK, %0d violations",
         n_ack_checked, n, n_placed_ok, n_wqe_ok, n_ack_bad));
    void'(check(n_ack_checked != 0 && n != 0 && n_placed_ok + n_ack_bad >= n,
                "ACK monitor: ACK frames and packets checked"));
  endfunction

  task cqe_write_mon(int node, omr_cq cq);
    omr_channel #(omr_axi_burst) ch = env.node[node].mem.wr_pub.subscribe(
        $sformatf("%s.cqwr%0d_%0d", name, node, cq.cqn));
    omr_axi_burst    b;
    byte unsigned    e                                                [$];
    omr_cqe          q;
    longint unsigned lo = cq.base;
    longint unsigned hi = cq.base + 64'(cq.entries()) * `OMR_CQE_BYTES;
    longint unsigned a;
    int unsigned     lanes;
    string           k;
    forever begin
      ch.get(b);
      if (b.addr >= hi || b.addr + b.total_bytes() <= lo || b.beats == 0) continue;
      lanes = b.strb.size() / b.beats;
      // Each entry of the ring whose first byte the burst wrote (strobe set).
      for (int unsigned bt = 0; bt < b.beats; bt++) begin
        longint unsigned lane_base = b.beat_addr(bt) & ~(64'(lanes) - 1);
        for (int unsigned i = 0; i < lanes; i++) begin
          a = lane_base + 64'(i);
          if (!b.strb[bt*lanes+i] || a < lo || a >= hi || (a - lo) % `OMR_CQE_BYTES != 0)
            continue;
          env.node[node].mem.read_bytes(a, `OMR_CQE_BYTES, e);
          q = new();
          q.from_bytes(e);
          k = cqe_key(32'(q.qpn), q.wqe_idx);
          if (!cqe_wr_cycle.exists(k)) cqe_wr_cycle[k] = env.core.cycle;
        end
      end
    end
  endtask

  task cqe_mon();
    omr_cqe e;
    cqe_ch = sb.cqe_pub.subscribe({name, ".cqe"});
    forever begin
      cqe_ch.get(e);
      polled[int'(e.qpn)].push_back(e);
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Latency of a message at B from the frames: rxb are the frames driven into B, txb B's TX
  // frames. From the last RX beat of the first copy of the message's last packet driven into
  // B (destination B's QPN, its PSN; a copy B dropped and A sent again counts from the first,
  // so a drop shows as delay) to the first beat of B's first ACK frame (to A's QPN, syndrome
  // ACK) after it whose PSN is at or after the packet's, and to the write of its receive CQE
  // (cqe_write_mon, by B's QPN and the receive WQE's index). -1 when not found.
  function void send_latency(omr_e2e_conn c, omr_ref_msg m, const ref omr_frame rxb[$],
                             const ref omr_frame txb[$], output longint ack_lat,
                             output longint cqe_lat);
    omr_pkt          p;
    bit       [23:0] lp = m.last_psn();
    longint unsigned first_copy = 0;
    string           k;
    ack_lat = -1;
    cqe_lat = -1;
    foreach (rxb[i]) begin
      p = omr_wire::parse(rxb[i].data);
      if (p.is_transport && p.opcode != `OMR_OPC_ACK && p.dqpn == 32'(c.qp[1].qid) &&
          p.psn[23:0] == lp) begin
        first_copy = rxb[i].last_cycle;
        break;
      end
    end
    if (first_copy == 0) return;
    foreach (txb[i]) begin
      if (txb[i].first_cycle <= first_copy) continue;
      p = omr_wire::parse(txb[i].data);
      if (p.is_transport && p.opcode == `OMR_OPC_ACK && p.dqpn == 32'(c.qp[0].qid) &&
          p.syndrome == `OMR_SYN_ACK && omr_ref_psn::not_after(lp, p.psn[23:0])) begin
        ack_lat = longint'(txb[i].first_cycle) - longint'(first_copy);
        break;
      end
    end
    if (m.rwqe != null) begin
      k = cqe_key(c.qp[1].qid, m.rwqe.rq_idx);
      if (cqe_wr_cycle.exists(k)) cqe_lat = longint'(cqe_wr_cycle[k]) - longint'(first_copy);
    end
  endfunction

  // Worst, mean, median, 90th and 99th percentile of v (sorted here); zeros when empty.
  static function void stats(ref longint v[$], output longint worst, output real mean,
                             output longint p50, output longint p90, output longint p99);
    real s = 0.0;
    worst = 0;
    mean  = 0.0;
    p50   = 0;
    p90   = 0;
    p99   = 0;
    if (v.size() == 0) return;
    v.sort();
    foreach (v[i]) s += real'(v[i]);
    worst = v[v.size()-1];
    mean  = s / real'(v.size());
    p50   = v[(v.size() - 1) / 2];
    p90   = v[((v.size() - 1) * 9) / 10];
    p99   = v[((v.size() - 1) * 99) / 100];
  endfunction

  // The RX parser's drop counters of node `node` (every reason), summed.
  task rx_drops(int node, output int unsigned n, output string line);
    int unsigned cnt[string];
    n    = 0;
    line = "";
    env.node[node].fw.rx_drop_counters(cnt);
    foreach (cnt[k]) begin
      if (k == "PASS_REQ" || k == "PASS_ACK" || k == "PASS_RAW" || k == "LOG_COUNT") continue;
      n += cnt[k];
      if (cnt[k] != 0) line = {line, $sformatf(" %s %0d", k, cnt[k])};
    end
  endtask
endclass
