// omr_e2e_write: RDMA Writes on one QP from A to B (+test=write), every result checked by the
// scoreboard against the reference model (CQEs, both memories, every frame and write burst)
// and, directly from the specification, per message: the requester's CQE (wrid, byte count,
// QPN, opcode, status, SQ index); B's destination bytes and the 64 bytes on either side; A's
// ceil(len/MTU) frames (opcodes, consecutive PSNs, QPN, remote address, rkey, length, payload,
// ack request on the last); B's ACK of the last PSN; no CQE on B. Plusargs: +len=N [200],
// +sges=1|2, +unaligned=1, +writes=N [2] (the first WQE in DRAM only, the rest pushed),
// +pace=1, +mtu_code=C [2: 1024 bytes], +viol_msg=M (message M's first SGE names a region
// without local read: error CQE OMR_ERR_LOC_PROT naming that WQE, nothing placed, the test
// ends there). Measurements: MEASURE doorbell_to_tx_<config> (pushed one-packet messages) and
// rx_to_ack_<config>, core_clk cycles.
class omr_e2e_write extends omr_e2e_base;
  int unsigned       len;
  int unsigned       sges;
  bit                unaligned;
  int unsigned       writes;
  bit                pace;
  bit          [2:0] mtu_code;
  int                viol_msg;

  function new(string name, omr_env env);
    super.new(name, env);
    len       = plusarg_int("len", 200);
    sges      = plusarg_int("sges", 1);
    unaligned = plusarg_int("unaligned", 0) != 0;
    writes    = plusarg_int("writes", 2);
    pace      = plusarg_int("pace", 0) != 0;
    mtu_code  = 3'(plusarg_int("mtu_code", int'(`OMR_MTU_1024)));
    viol_msg  = plusarg_int("viol_msg", -1);
  endfunction

  virtual function void configure();
    super.configure();
    if (pace) begin
      env.node[0].mac.tx_pace_gbps = omr_tb_cfg_pkg::LINK_GBPS;
      env.node[1].mac.tx_pace_gbps = omr_tb_cfg_pkg::LINK_GBPS;
      env.node[0].mac.rx_pace_gbps = omr_tb_cfg_pkg::LINK_GBPS;
      env.node[1].mac.rx_pace_gbps = omr_tb_cfg_pkg::LINK_GBPS;
    end
  endfunction

  virtual task body();
    omr_fw_agent                  fa = env.node[0].fw;
    omr_fw_agent                  fb = env.node[1].fw;
    omr_cq                        cqa;
    omr_cq                        cqb;
    omr_qp                        qa;
    omr_qp                        qb;
    omr_mr                        src                                                  [2];
    omr_mr                        dst;
    omr_mr                        noread;
    omr_wqe                       w;
    omr_cqe                       e;
    byte unsigned                 data                                                 [$];
    byte unsigned                 part                                                 [$];
    bit                    [63:0] sva                                                  [2];
    int unsigned                  slen                                                 [2];
    bit                    [63:0] rva;
    bit                    [15:0] idx;
    bit                    [23:0] psn;
    int unsigned                  mtu;
    int unsigned                  npkts;
    longint unsigned              db_cycle;
    omr_ref_msg                   rm;
    omr_channel #(omr_cqe)        cqe_ch = sb.cqe_pub.subscribe({full_name(), ".cqe"});
    int unsigned                  n_cqe_b = 0;

    info($sformatf(
         "%0d writes of %0d bytes, %0d SGEs, unaligned %0d, paced %0d, MTU code %0d",
         writes,
         len,
         sges,
         unaligned,
         pace,
         mtu_code
         ));
    setup_eq();
    make_cq(0, 0, 6, 1'b1, cqa);
    make_cq(1, 0, 6, 1'b1, cqb);
    connect_qps(5, 9, mtu_code, 24'h00_0100 + 24'(rng.range(0, 255)), 24'h00_0800, pd, 0, 0, qa,
                qb);
    model.add_conn(0, qa, qb);
    mtu = qa.mtu();
    // Source regions on A (local read), destination region on B (remote write).
    for (int s = 0; s < 2; s++)
      src[s] = fa.register_region(
          64'h0000_7F00_0000_0000 + 64'(s) * 64'h100_0000,
          64'(writes) * 64'(len) + 8192,
          pd,
          8'(1 << `OMR_KR_LOCAL_READ)
      );
    // A region without local read: the SGE key of the violating message (+viol_msg).
    noread = fa.register_region(64'h0000_7E00_0000_0000, 64'(len) + 8192, pd,
                                8'(1 << `OMR_KR_REMOTE_WRITE));
    dst = fb.register_region(
        64'h0000_5500_0000_0000,
        64'(writes) * 64'(len + 4096) + 8192,
        pd,
        8'(1 << `OMR_KR_REMOTE_WRITE)
    );
    env.wd.set_note("enabling");
    env.enable();
    psn = qa.npsn0;

    for (int m = 0; m < writes; m++) begin
      bit push = (m != 0);
      // Source pieces and the remote address of message m.
      slen[0] = (sges == 2) ? len / 3 + 1 : len;
      slen[1] = len - slen[0];
      for (int s = 0; s < 2; s++)
      sva[s] = src[s].va + 64'(m) * 64'(len) + (unaligned ? 64'(5 + 2 * s) : 64'h40);
      rva = dst.va + 64'(m) * 64'(len + 4096) + 64'h100 + (unaligned ? 64'h11 : 64'h0);
      data.delete();
      for (int s = 0; s < sges; s++) begin
        fill_random(0, src[s], sva[s], slen[s], part);
        data = {data, part};
      end
      // Guard pattern over the destination and 64 bytes on either side.
      part.delete();
      repeat (len + 128) part.push_back(8'hA5);
      dst.write_va(env.node[1].mem, rva - 64, part);
      model.track_va(1, dst, rva - 64, len + 128, $sformatf("write %0d destination", m));
      w        = new();
      w.opcode = `OMR_WOP_WRITE;
      w.flags  = 8'(1 << `OMR_WQF_SIGNALED);
      w.raddr  = rva;
      w.rkey   = dst.key();
      w.wrid   = 64'hC0DE_0000_0000_0000 | 64'(m);
      for (int s = 0; s < sges; s++) begin
        if (m == viol_msg && s == 0) w.add_sge(noread.va + 64'h40, slen[s], noread.key());
        else w.add_sge(sva[s], slen[s], src[s].key());
      end
      npkts = (len == 0) ? 1 : (len + mtu - 1) / mtu;
      fa.post_send(qa, w, push, idx);
      rm = model.post_send(0, qa, w, idx);
      env.wd.set_note($sformatf("write %0d: doorbell, frames, ACK and CQE", m));
      fa.ring_sq(qa);
      db_cycle = fa.last_db_cycle;
      rm.t_db  = db_cycle;
      sb.note_progress();
      wait_sb_cqe(cqe_ch, qa.qid, qb.qid, e, n_cqe_b, $sformatf("write %0d: requester CQE on A", m
                  ));
      // Give the ACK and any stray frame time to arrive before frames are compared.
      env.wait_core(200);
      if (m == viol_msg) begin
        check_violation(e, w, idx, m, dst, rva);
        break;
      end
      if (e != null) check_cqe(e, w, qa, idx, m);
      void'(compare_va(1, dst, rva, data, $sformatf("write %0d: B's destination bytes", m)));
      void'(check_guard(1, dst, rva - 64, 64, 8'hA5, $sformatf("write %0d: bytes before", m)));
      void'(check_guard(1, dst, rva + 64'(len), 64, 8'hA5, $sformatf("write %0d: bytes after", m)));
      check_frames(qa, qb, w, data, psn, npkts, m, push, db_cycle);
      psn = 24'(psn + npkts);
    end
    drain_traffic("writes");
    finish_e2e();
    while (cqe_ch.try_get(e)) if (e.qpn == 24'(qb.qid)) n_cqe_b++;
    void'(check(n_cqe_b == 0, $sformatf("B wrote %0d CQEs for Writes without immediate", n_cqe_b)));
  endtask

  // Waits for the scoreboard to poll A's next CQE of QP qa (the scoreboard polls both CQs and
  // compares every CQE with the model); counts CQEs of B's QP qb seen meanwhile. Gives up after
  // cqe_timeout cycles, or at once when traffic has stalled (+stall_cycles, omr_e2e_base).
  task wait_sb_cqe(omr_channel#(omr_cqe) ch, int unsigned qa, int unsigned qb, output omr_cqe e,
                   ref int unsigned n_b, input string what);
    omr_cqe got;
    env.wd.set_note(what);
    e = null;
    for (int unsigned n = 0; n < cqe_timeout && e == null && !stall_seen; n++) begin
      @(posedge env.core.clk);
      if (sb.stalled(stall_cycles)) stalled_now(what);
      while (e == null && ch.try_get(
          got
      )) begin
        if (got.qpn == 24'(qa)) e = got;
        else if (got.qpn == 24'(qb)) n_b++;
      end
    end
    if (e == null) begin
      error($sformatf("%s: no CQE of QP %0d within %0d cycles", what, qa, cqe_timeout));
      diagnose();
    end
  endtask

  function void check_cqe(omr_cqe e, omr_wqe w, omr_qp qa, bit [15:0] idx, int m);
    string t = $sformatf("write %0d CQE", m);
    void'(check(e.wrid == w.wrid, $sformatf("%s: wrid 0x%0h, expected 0x%0h", t, e.wrid, w.wrid)));
    void'(check(
        e.byte_len == len, $sformatf("%s: byte count %0d, expected %0d", t, e.byte_len, len)
    ));
    void'(check(e.qpn == 24'(qa.qid), $sformatf("%s: QPN %0d, expected %0d", t, e.qpn, qa.qid)));
    void'(check(
        e.opcode == `OMR_CQE_OPC_WRITE,
        $sformatf(
            "%s: opcode %0d, expected %0d", t, e.opcode, `OMR_CQE_OPC_WRITE)
    ));
    void'(check(e.status == `OMR_ERR_NONE, $sformatf("%s: status 0x%02h", t, e.status)));
    void'(check(e.wqe_idx == idx, $sformatf("%s: SQ index %0d, expected %0d", t, e.wqe_idx, idx)));
  endfunction

  // The frames of message m: A's data packets and B's ACK.
  function void check_frames(omr_qp qa, omr_qp qb, omr_wqe w, const ref byte unsigned data[$],
                             input bit [23:0] psn0, input int unsigned npkts, input int m,
                             input bit push, input longint unsigned db_cycle);
    omr_frame fa[$];
    omr_frame fb[$];
    omr_frame rb[$];
    omr_pkt p;
    omr_pkt ack;
    bit [7:0] exp_opc;
    byte unsigned got[$];
    int unsigned mtu = qa.mtu();
    string t;
    int unsigned k;
    bit [23:0] last_psn;
    bit seen[int unsigned];
    bit lossless = env.link.drop_pm == 0 && env.link.dup_pm == 0 && env.link.reorder_pm == 0 &&
        env.link.corrupt_pm == 0;
    drain(tx[0], fa);
    drain(tx[1], fb);
    drain(rx[1], rb);
    // On a loss-free link A sends each packet once, in PSN order; with link impairments
    // (+link_*_pm) retransmissions are legal, so each frame is checked against the packet its
    // PSN names and every PSN of the message must appear.
    if (lossless)
      void'(check(
          fa.size() == npkts,
          $sformatf(
              "write %0d: A sent %0d frames, expected %0d", m, fa.size(), npkts)
      ));
    seen.delete();
    foreach (fa[i]) begin
      p = omr_wire::parse(fa[i].data);
      t = $sformatf("write %0d frame %0d", m, i);
      if (!check(p.is_transport, $sformatf("%s: not a transport frame", t))) continue;
      k = int'(24'(p.psn[23:0] - psn0));
      if (lossless)
        void'(check(k == i, $sformatf("%s: PSN 0x%0h, expected 0x%0h", t, p.psn, 24'(psn0 + i))));
      if (!check(
              k < npkts,
              $sformatf(
                  "%s: PSN 0x%0h outside the message (first 0x%0h)", t, p.psn, psn0)
          ))
        continue;
      seen[k] = 1'b1;
      t       = $sformatf("write %0d packet %0d", m, k);
      if (npkts == 1) exp_opc = `OMR_OPC_WRITE_ONLY;
      else if (k == 0) exp_opc = `OMR_OPC_WRITE_FIRST;
      else if (k == npkts - 1) exp_opc = `OMR_OPC_WRITE_LAST;
      else exp_opc = `OMR_OPC_WRITE_MIDDLE;
      void'(check(
          p.opcode == exp_opc, $sformatf("%s: opcode 0x%02h, expected 0x%02h", t, p.opcode, exp_opc)
      ));
      void'(check(
          p.dqpn == 32'(qb.qid),
          $sformatf(
              "%s: destination QPN %0d, expected %0d", t, p.dqpn, qb.qid)
      ));
      void'(check(
          p.raddr == w.raddr + 64'(k * mtu),
          $sformatf(
              "%s: remote address 0x%0h, expected 0x%0h", t, p.raddr, w.raddr + k * mtu)
      ));
      void'(check(
          p.rkey == w.rkey, $sformatf("%s: rkey 0x%0h, expected 0x%0h", t, p.rkey, w.rkey)
      ));
      void'(check(p.length == len, $sformatf("%s: length %0d, expected %0d", t, p.length, len)));
      if (lossless)
        void'(check(
            p.ack_req() == (k == npkts - 1), $sformatf("%s: ack request %0d", t, p.ack_req())
        ));
      got = data[k*mtu : k*mtu+((k==npkts-1)?len-k*mtu : mtu)-1];
      void'(check(
          p.payload == got,
          $sformatf(
              "%s: payload (%0d bytes) differs from the source", t, p.payload.size())
      ));
    end
    void'(check(
        seen.size() == npkts, $sformatf("write %0d: %0d of %0d PSNs sent", m, seen.size(), npkts)
    ));
    // Doorbell to first TX beat: pushed WQE, context hot (every message after the first);
    // the target's case is a single-packet Write, other sizes are named by their packets.
    if (fa.size() != 0 && push)
      omr_report::measure((npkts == 1) ? $sformatf("doorbell_to_tx_%s", omr_tb_cfg_pkg::CFG_NAME
                          ) : $sformatf("doorbell_to_tx_%0dpkt_%s", npkts, omr_tb_cfg_pkg::CFG_NAME
                          ), real'(fa[0].first_cycle - db_cycle), "core_cycles");
    // B's ACK for the last PSN (with link impairments B may also have sent ACKs of earlier
    // PSNs, duplicates or NAKs: the matching ACK is searched for).
    ack      = null;
    last_psn = 24'(32'(psn0) + npkts - 1);
    foreach (fb[j]) begin
      p = omr_wire::parse(fb[j].data);
      if (!p.is_transport || p.opcode != `OMR_OPC_ACK) continue;
      if (lossless) begin
        void'(check(
            p.psn == 32'(last_psn) && p.syndrome == `OMR_SYN_ACK && p.dqpn == 32'(qa.qid),
            $sformatf(
                "write %0d ACK: PSN 0x%0h syndrome 0x%02h QPN %0d, expected 0x%0h 0 %0d",
                m,
                p.psn,
                p.syndrome,
                p.dqpn,
                last_psn,
                qa.qid)
        ));
      end else if (p.psn != 32'(last_psn) || p.syndrome != `OMR_SYN_ACK) begin
        continue;
      end
      ack = p;
      // Measured on a loss-free link only (a late duplicate would be taken as the last RX beat).
      if (rb.size() != 0 && lossless) begin
        // A single-packet first message finds B's context cold (a miss): named apart.
        if (m == 0 && npkts == 1)
          omr_report::measure($sformatf("rx_to_ack_cold_%s", omr_tb_cfg_pkg::CFG_NAME),
                              real'(fb[j].first_cycle - rb[rb.size()-1].last_cycle), "core_cycles");
        else
          omr_report::measure($sformatf("rx_to_ack_%s", omr_tb_cfg_pkg::CFG_NAME),
                              real'(fb[j].first_cycle - rb[rb.size()-1].last_cycle), "core_cycles");
      end
      break;
    end
    void'(check(
        ack != null,
        $sformatf(
            "write %0d: no ACK of PSN 0x%0h from B (B sent %0d frames)", m, last_psn, fb.size())
    ));
    if (lossless)
      void'(check(
          fb.size() == 1,
          $sformatf(
              "write %0d: B sent %0d frames, expected 1 (the ACK)", m, fb.size())
      ));
  endfunction

  // Message m's first SGE names a region without local read (Requirements, Errors: an access
  // violation moves the QP to the error state with an error CQE): its CQE carries the WQE's
  // work request id and SQ index and status OMR_ERR_LOC_PROT, and none of its payload reaches B.
  function void check_violation(omr_cqe e, omr_wqe w, bit [15:0] idx, int m, omr_mr dst,
                                bit [63:0] rva);
    string t = $sformatf("write %0d (local read violation) CQE", m);
    if (!check(e != null, {t, " received"})) return;
    void'(check(e.wrid == w.wrid, $sformatf("%s: wrid 0x%0h, expected 0x%0h", t, e.wrid, w.wrid)));
    void'(check(e.wqe_idx == idx, $sformatf("%s: SQ index %0d, expected %0d", t, e.wqe_idx, idx)));
    void'(check(
        e.status == `OMR_ERR_LOC_PROT,
        $sformatf(
            "%s: status 0x%02h, expected 0x%02h", t, e.status, `OMR_ERR_LOC_PROT)
    ));
    void'(check_guard(1, dst, rva - 64, len + 128, 8'hA5, {t, ": B's destination untouched"}));
  endfunction

endclass
