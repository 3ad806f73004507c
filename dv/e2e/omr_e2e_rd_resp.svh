// omr_e2e_rd_resp: the responder side of RDMA Read (+test=rd_resp). A posts Read WQEs on one
// QP; B answers from a region with remote read rights. Checked directly from the Transport
// format chapter and B's memory, at B's MAC TX port: for Read m of n bytes, the read-response
// frames to A's QP carry the PSNs psn_m .. psn_m + max(1, ceil(n / MTU)) - 1 (psn_m: A's
// first PSN plus the PSNs of the earlier Reads), opcode READ_RSP_ONLY, or FIRST, MIDDLE ...
// LAST by position, flags, bytes 12..23 and 28..31 zero (the header table lists no field of a
// read response there: syndrome byte 0x00, i.e. ACK, and no MSN), length field zero, and as
// payload the bytes of B's region at the Read's remote address plus (PSN - psn_m) * MTU;
// every PSN of every Read is
// answered at least once, and a repeated PSN (a duplicate Read replayed) carries the same
// packet. B sends no NAK. Plusargs: +len=N [3000], +reads=N [3], +mtu_code=C [2], +depth=D
// [0: B's QP keeps the default RD_RESP_DEPTH]: with D below the number of Reads (posted at
// once, each long enough that the first is still being answered when the others arrive), the
// Reads 0 .. D-1 are answered as above, Read D is refused with one NAK invalid of its PSN (the
// Responder chapter, Read requests: a new Read beyond the queue's depth) and never answered,
// and a Read after it is answered, if at all, only after that NAK in B's frame order: the
// refusal waits in the table's last stage until the generator takes it between jobs (Flow
// control), the table decides one operation at a time, and B's QP reaches the error state
// only with the refusal's error report, so a later Read may be decided after Read 0's job
// ended and recycle its entry (Window; A is in error by then and places none of it).
// +viol=1: one Read of four MTUs whose
// last two packets lie past the end of B's region (its first byte inside, its last byte
// outside: a bounds violation at the key unit, Key and translation unit chapter). The
// responder decides a Read's access when it accepts it, from its first and last byte
// (Responder chapter, Read requests, Access check), so the Read is refused whole: B sends no
// read response for any of its PSNs and exactly one NAK, NAK access with the Read's PSN (the
// tail's NAK for the failed packet; the context write sets NAK_SENT, and B's QP is then in
// ERROR, so no second NAK is expected); A's local buffer of the Read is unchanged (read
// byte by byte from A's memory, value and written mark, before the Read and after the
// traffic).
// The Reads are also posted to the reference model, which checks every frame, A's READ CQEs,
// A's memory and both QPs' error events (the test waits for the CQEs). With +depth the test
// declares A's Reads still being answered at B (hold_read_answers: they are posted at once and
// the first is long enough), so the model refuses Read D with NAK invalid, both QPs to ERROR
// with OMR_ERR_REM_INV, and flushes the Reads behind it; with +viol its rkey check refuses
// the whole Read (nothing placed in A's buffer, NAK access, both QPs to ERROR with
// OMR_ERR_REM_ACC, the Read's CQE with OMR_ERR_REM_ACC).
// Measurement: MEASURE rd_req_to_rsp_<config>, core_clk cycles from the last beat of the first
// Read request into B to the first beat of its first response out of B.
class omr_e2e_rd_resp extends omr_e2e_base;
  int unsigned       len;
  int unsigned       reads;
  bit          [2:0] mtu_code;
  int unsigned       depth;
  bit                viol;

  function new(string name, omr_env env);
    super.new(name, env);
    len      = plusarg_int("len", 3000);
    reads    = plusarg_int("reads", 3);
    mtu_code = 3'(plusarg_int("mtu_code", int'(`OMR_MTU_1024)));
    depth    = plusarg_int("depth", 0);
    viol     = plusarg_int("viol", 0) != 0;
  endfunction

  virtual task body();
    omr_fw_agent         fa = env.node[0].fw;
    omr_fw_agent         fb = env.node[1].fw;
    omr_cq               cqa;
    omr_cq               cqb;
    omr_qp               qa;
    omr_qp               qb;
    omr_mr               src;
    omr_mr               dst;
    omr_wqe              w;
    byte unsigned        data                [$];
    byte unsigned        srcb                [$];
    bit           [63:0] rva                 [$];
    bit           [23:0] psn0                [$];
    int unsigned         npk                 [$];
    bit           [15:0] idx;
    bit           [23:0] psn;
    int unsigned         mtu;
    omr_frame            fb_q                [$];
    omr_frame            rb_q                [$];
    byte unsigned        dst_before          [$];
    bit                  dst_written         [$];
    byte unsigned        t                   [$];

    if (viol) begin
      reads = 1;
      len   = 4 * (256 << mtu_code);
    end
    info($sformatf("%0d Reads of %0d bytes, MTU code %0d", reads, len, mtu_code));
    setup_eq();
    make_cq(0, 0, 6, 1'b1, cqa);
    make_cq(1, 0, 6, 1'b1, cqb);
    connect_qps(5, 9, mtu_code, 24'h00_0100 + 24'(rng.range(0, 255)), 24'h00_0800, pd, 0, 0, qa,
                qb);
    if (depth != 0) begin
      // Written again before the queues are enabled: the same line with RD_RESP_DEPTH.
      qb.rd_resp_depth = 4'(depth);
      fb.create_qp(qb);
    end
    model.add_conn(0, qa, qb);
    if (depth != 0) model.hold_read_answers(0, qa);
    mtu = qa.mtu();
    // Source on B (remote read), filled with random bytes; destination on A (local write).
    src = fb.register_region(
        64'h0000_6600_0000_0000,
        64'(reads) * 64'(len + 4096) + 8192,
        pd,
        8'(1 << `OMR_KR_REMOTE_READ)
    );
    dst = fa.register_region(
        64'h0000_5500_0000_0000,
        64'(reads) * 64'(len + 4096) + 8192,
        pd,
        8'(1 << `OMR_KR_LOCAL_WRITE)
    );
    fill_random(1, src, src.va, reads * (len + 4096) + 8192, srcb);
    env.wd.set_note("enabling");
    env.enable();
    psn = qa.npsn0;
    for (int m = 0; m < reads; m++) begin
      // +viol: two MTUs and 100 bytes before the region's end.
      if (viol) rva.push_back(src.va + 64'(reads) * 64'(len + 4096) + 8192 - 64'(2 * mtu + 100));
      else rva.push_back(src.va + 64'(m) * 64'(len + 4096) + 64'(m * 24));
      psn0.push_back(psn);
      npk.push_back((len == 0) ? 1 : (len + mtu - 1) / mtu);
      psn      = 24'(psn + 24'(npk[m]));
      w        = new();
      w.opcode = `OMR_WOP_READ;
      w.flags  = 8'(1 << `OMR_WQF_SIGNALED);
      w.raddr  = rva[m];
      w.rkey   = src.key();
      w.wrid   = 64'hBEAD_0000_0000_0000 | 64'(m);
      w.add_sge(dst.va + 64'(m) * 64'(len + 4096), len, dst.key());
      fa.post_send(qa, w, 1'b0, idx);
      void'(model.post_send(0, qa, w, idx));
    end
    // +viol: A's local buffer before the Read (the refused Read must leave it unchanged).
    if (viol)
      for (int unsigned i = 0; i < len; i++) begin
        env.node[0].mem.read_bytes(dst.va2pa(dst.va + 64'(i)), 1, t);
        dst_before.push_back(t[0]);
        dst_written.push_back(env.node[0].mem.is_written(dst.va2pa(dst.va + 64'(i))));
      end
    env.wd.set_note("Read requests and B's responses");
    fa.ring_sq(qa);
    env.wait_core(20000 + reads * len / 8);
    drain_traffic("reads");
    drain(tx[1], fb_q);
    drain(rx[1], rb_q);
    check_responses(qa, fb_q, rva, psn0, npk, srcb, src.va, mtu);
    if (viol) begin
      int unsigned n_diff = 0;
      for (int unsigned i = 0; i < len; i++) begin
        env.node[0].mem.read_bytes(dst.va2pa(dst.va + 64'(i)), 1, t);
        if (t[0] != dst_before[i] ||
            env.node[0].mem.is_written(dst.va2pa(dst.va + 64'(i))) != dst_written[i])
          n_diff++;
      end
      void'(check(n_diff == 0, $sformatf(
                  "A's local buffer of the refused Read: %0d of %0d bytes changed", n_diff, len)));
    end
    // B's first Read request in and its first response out (no requirement bounds it).
    foreach (rb_q[i]) begin
      omr_pkt p = omr_wire::parse(rb_q[i].data);
      if (p.is_transport && p.opcode == `OMR_OPC_READ_REQ) begin
        foreach (fb_q[j]) begin
          omr_pkt r = omr_wire::parse(fb_q[j].data);
          if (r.is_transport && r.opcode >= `OMR_OPC_READ_RSP_FIRST &&
              r.opcode <= `OMR_OPC_READ_RSP_ONLY && r.psn == p.psn) begin
            omr_report::measure($sformatf("rd_req_to_rsp_%s", omr_tb_cfg_pkg::CFG_NAME),
                                real'(fb_q[j].first_cycle - rb_q[i].last_cycle), "core_cycles");
            break;
          end
        end
        break;
      end
    end
    finish_e2e();
  endtask

  function void check_responses(omr_qp qa, omr_frame fb_q[$], bit [63:0] rva[$], bit [23:0] psn0[$],
                                int unsigned npk[$], byte unsigned srcb[$], bit [63:0] base,
                                int unsigned mtu);
    omr_pkt             p;
    bit           [7:0] exp_opc;
    int                 m;
    int unsigned        k;
    int unsigned        n;
    int unsigned        n_rsp = 0;
    int unsigned        n_rep = 0;
    int                 at;
    int                 n_ans;
    int unsigned        n_nak = 0;
    byte unsigned       exp_pay          [$];
    bit                 seen             [string];
    string              t;
    // Reads answered: all, or with +depth below the number of Reads the first depth of them.
    n_ans = (depth != 0 && depth < reads) ? int'(depth) : int'(reads);
    foreach (fb_q[i]) begin
      p = omr_wire::parse(fb_q[i].data);
      if (!p.is_transport || p.dqpn != 32'(qa.qid)) continue;
      if (p.opcode == `OMR_OPC_ACK) begin
        if (p.syndrome == `OMR_SYN_ACK) continue;
        n_nak++;
        if (viol) begin
          void'(check(
              p.syndrome == `OMR_SYN_NAK_ACC && p.psn == 32'(psn0[0]),
              $sformatf(
                  "B sent NAK syndrome 0x%02h PSN 0x%0h (expected NAK access, the Read's PSN 0x%0h)",
                  p.syndrome,
                  p.psn,
                  psn0[0])
          ));
          continue;
        end
        void'(check(
            n_ans < int'(reads) && p.syndrome == `OMR_SYN_NAK_INV && p.psn == 32'(psn0[n_ans]),
            $sformatf(
                "B sent NAK syndrome 0x%02h PSN 0x%0h (expected: %s)",
                p.syndrome,
                p.psn,
                (n_ans < int'(reads)) ? $sformatf(
                    "one NAK invalid of PSN 0x%0h", psn0[n_ans]
                ) : "no NAK")
        ));
        continue;
      end
      if (!check(
              p.opcode >= `OMR_OPC_READ_RSP_FIRST && p.opcode <= `OMR_OPC_READ_RSP_ONLY,
              $sformatf(
                  "B frame %0d: opcode 0x%02h is not a read response", i, p.opcode)
          ))
        continue;
      n_rsp++;
      // The Read this PSN belongs to.
      m = -1;
      foreach (psn0[r]) if (24'(p.psn[23:0] - psn0[r]) < 24'(npk[r])) m = r;
      if (!check(m >= 0, $sformatf("read response PSN 0x%0h belongs to no Read", p.psn))) continue;
      // +viol: the Read is refused at acceptance, so none of its PSNs is answered.
      if (!check(
              !viol,
              $sformatf(
                  "read response PSN 0x%0h (packet %0d) of the Read refused at acceptance",
                  p.psn,
                  int'(24'(p.psn[23:0] - psn0[m])))
          ))
        continue;
      if (!check(m != n_ans, $sformatf("read response PSN 0x%0h of Read %0d, refused", p.psn, m)))
        continue;
      if (!check(
              m < n_ans || n_nak != 0,
              $sformatf(
                  "read response PSN 0x%0h of Read %0d before the NAK invalid of Read %0d",
                  p.psn,
                  m,
                  n_ans)
          ))
        continue;
      k = int'(24'(p.psn[23:0] - psn0[m]));
      t = $sformatf("Read %0d packet %0d", m, k);
      if (seen.exists(t)) n_rep++;
      seen[t] = 1'b1;
      if (npk[m] == 1) exp_opc = `OMR_OPC_READ_RSP_ONLY;
      else if (k == 0) exp_opc = `OMR_OPC_READ_RSP_FIRST;
      else if (k == npk[m] - 1) exp_opc = `OMR_OPC_READ_RSP_LAST;
      else exp_opc = `OMR_OPC_READ_RSP_MIDDLE;
      void'(check(
          p.opcode == exp_opc, $sformatf("%s: opcode 0x%02h, expected 0x%02h", t, p.opcode, exp_opc)
      ));
      void'(check(
          p.raddr == 64'd0 && p.rkey == 32'd0 && p.imm == 32'd0 && p.th_flags == 8'd0,
          $sformatf(
              "%s: bytes 12..19 0x%0h, key 0x%0h, immediate 0x%0h, flags 0x%02h: expected zero",
              t,
              p.raddr,
              p.rkey,
              p.imm,
              p.th_flags)
      ));
      void'(check(p.length == 32'd0, $sformatf("%s: length field %0d", t, p.length)));
      n = (k == npk[m] - 1) ? len - k * mtu : mtu;
      if (len == 0) n = 0;
      exp_pay.delete();
      at = int'(rva[m] - base) + int'(k * mtu);
      for (int b = 0; b < int'(n); b++) exp_pay.push_back(srcb[at+b]);
      void'(check(
          p.payload == exp_pay,
          $sformatf(
              "%s: payload of %0d bytes differs from B's memory (%0d expected)",
              t,
              p.payload.size(),
              n)
      ));
    end
    if (viol)
      void'(check(n_nak == 1, $sformatf("%0d NAKs from B, expected one NAK access", n_nak)));
    else if (n_ans < int'(reads))
      void'(check(n_nak == 1, $sformatf("%0d NAKs from B, expected one NAK invalid", n_nak)));
    foreach (psn0[r])
    if (r < n_ans && !viol)
      for (int unsigned j = 0; j < npk[r]; j++)
      void'(check(
          seen.exists(
              $sformatf("Read %0d packet %0d", r, j)
          ),
          $sformatf(
              "Read %0d packet %0d (PSN 0x%0h) never answered", r, j, 24'(psn0[r] + j))
      ));
    info($sformatf("%0d read-response frames from B, %0d of them repeats", n_rsp, n_rep));
  endfunction
endclass
