// omr_e2e_push_kind: pushed two-block WQEs of raw and reliable queues through the same
// segmenter slots (DRAM structures, SQ rings and WQEs, and WQE parser and segmenter, WQE
// checks: RAW is well formed on a raw queue, WRITE and SEND on a reliable-connection queue;
// Hint at dispatch: a pushed control block may reach the slot before the context). On A,
// +raws raw queues (NUM_QP + +raw_first on, default 3 from 0 at boot-25g, 8 from 32 at
// enclosure-100g) and +rcs connections (default 5 at boot-25g, 8 at enclosure-100g) whose
// queues sit in descriptor cells of their own (low QPN bits differ). +rounds rounds (default
// 8); in each, every queue gets one signaled two-block WQE whose control block is pushed
// (index word after the 16 words) after QP_CMD FLUSH of its context line (the context read
// at dispatch misses, so a hinted pushed block arrives first), raw and reliable queues in
// turn:
//   raw: opcode RAW, flags signaled and UDP checksum, a 166-byte IPv4/UDP frame (IPv4 checksum
//        written by the test, UDP checksum zero) in three SGEs of 11, 88 and 67 bytes;
//   reliable: a Write of 3 to 600 bytes in three SGEs (Writes only: a Send failed as malformed
//        would leave its receive CQE at B outstanding and stop the rounds).
// Even rounds push every WQE first and then ring the doorbells back to back (services
// overlap, so slots are taken in turn); odd rounds ring each doorbell after its push (one
// service at a time, each dispatch in a slot that last served the other kind). A round's
// completions are awaited before the next. Checks: every CQE status 0 with its fields (the
// scoreboard against the model: RAW_SEND CQEs for the raw WQEs, requester CQEs and data for
// the reliable ones), every frame A sends predicted and every predicted raw frame sent (the
// model writes the UDP checksum, so a frame matches only with a correct one), every raw frame
// A sent parsed with a correct UDP checksum, and the dump check of the raw frames (a side file
// beside A's dump lists them: dv/py/raw_tx_check.py, scapy).
class omr_e2e_push_kind extends omr_e2e_base;
  localparam bit [63:0] RAW_VA = 64'h0000_7B00_0000_0000;
  localparam int unsigned RAW_LEN = 166;
  localparam int unsigned SLOT = 256;

  int unsigned n_raw;
  int unsigned raw_first;
  int unsigned n_rc;
  int unsigned n_rounds;
  omr_qp       rawq         [$];
  omr_mr       raw_mr;
  int unsigned n_raw_posted;
  string       raw_lines    [$];

  function new(string name, omr_env env);
    super.new(name, env);
    n_raw     = plusarg_int("raws", (omr_tb_cfg_pkg::NUM_RAW > 8) ? 8 : 3);
    raw_first = plusarg_int("raw_first", (omr_tb_cfg_pkg::NUM_RAW > 8) ? 32 : 0);
    n_rc      = plusarg_int("rcs", (omr_tb_cfg_pkg::NUM_RAW > 8) ? 8 : 5);
    n_rounds  = plusarg_int("rounds", 8);
    if (raw_first + n_raw > omr_tb_cfg_pkg::NUM_RAW) error("+raw_first, +raws: too many");
  endfunction

  // A 166-byte IPv4/UDP frame from A's MAC and IP, a random payload, the IPv4 checksum written
  // and the UDP checksum zero.
  protected function void raw_frame(ref byte unsigned f[$]);
    bit          [47:0] smac = env.node[0].fw.mac;
    bit          [47:0] dmac = 48'h02_00_00_00_00_99;
    bit          [31:0] sip = env.node[0].fw.ip;
    bit          [31:0] dip = env.node[1].fw.ip;
    bit          [15:0] c;
    int unsigned        tot = RAW_LEN - 14;
    f.delete();
    for (int k = 5; k >= 0; k--) f.push_back(dmac[8*k+:8]);
    for (int k = 5; k >= 0; k--) f.push_back(smac[8*k+:8]);
    f.push_back(8'h08);
    f.push_back(8'h00);
    f.push_back(8'h45);
    f.push_back(8'h00);
    f.push_back(8'(tot >> 8));
    f.push_back(8'(tot));
    f.push_back(rng.next_byte());
    f.push_back(rng.next_byte());
    f.push_back(8'h40);
    f.push_back(8'h00);
    f.push_back(8'd64);
    f.push_back(8'd17);
    f.push_back(8'h00);
    f.push_back(8'h00);
    for (int k = 3; k >= 0; k--) f.push_back(sip[8*k+:8]);
    for (int k = 3; k >= 0; k--) f.push_back(dip[8*k+:8]);
    f.push_back(8'h9C);
    f.push_back(8'h40);
    f.push_back(8'h12);
    f.push_back(8'h34);
    f.push_back(8'((tot - 20) >> 8));
    f.push_back(8'(tot - 20));
    f.push_back(8'h00);
    f.push_back(8'h00);
    while (f.size() < RAW_LEN) f.push_back(rng.next_byte());
    c     = ~omr_wire::csum16(f, 14, 20);
    f[24] = c[15:8];
    f[25] = c[7:0];
  endfunction

  // One pushed raw WQE on raw queue q (not rung).
  protected task post_raw(omr_qp q, int unsigned r, int unsigned i);
    omr_fw_agent         fa = env.node[0].fw;
    omr_wqe              w = new();
    byte unsigned        f                                     [$];
    int unsigned         slot_i = r * n_raw + i;
    bit           [63:0] va = RAW_VA + 64'(SLOT) * 64'(slot_i);
    bit           [15:0] idx;
    string               line;
    raw_frame(f);
    raw_mr.write_va(env.node[0].mem, va, f);
    w.opcode = `OMR_WOP_RAW;
    w.flags  = 8'((1 << `OMR_WQF_SIGNALED) | (1 << `OMR_WQF_UDP_CSUM));
    w.wrid   = {16'h7A7B, 48'(next_wrid++)};
    w.add_sge(va, 11, raw_mr.key());
    w.add_sge(va + 64'd11, 88, raw_mr.key());
    w.add_sge(va + 64'd99, 67, raw_mr.key());
    void'(check(w.nblocks() == 2, $sformatf("raw WQE of %0d blocks, 2 intended", w.nblocks())));
    fa.qp_cmd(`OMR_QPC_FLUSH, q.qid);
    fa.post_send(q, w, 1'b1, idx);
    model.raw_send(0, q, w, idx, f, $sformatf("round %0d raw queue %0d SQ[%0d]", r, q.qid, idx));
    omr_ref_raw_steer::tx_offload(f, w.flags);
    line = $sformatf("raw %02h ", w.flags);
    foreach (f[k]) line = {line, $sformatf("%02h", f[k])};
    raw_lines.push_back(line);
    n_raw_posted++;
  endtask

  // One pushed reliable WQE on connection c (not rung): a Write. (A Send failed as malformed
  // leaves its receive CQE at B outstanding and stops the rounds; a Write's flush CQE does not.)
  protected task post_rc(omr_e2e_conn c, int unsigned r);
    omr_wqe     w;
    omr_ref_msg m;
    w       = write_wqe(c, 0, 1'b0, rng.range(3, 600), 3, 1'b1);
    w.flags = 8'(1 << `OMR_WQF_SIGNALED);
    void'(check(
        w.nblocks() == 2, $sformatf("reliable WQE of %0d blocks, 2 intended", w.nblocks())
    ));
    env.node[0].fw.qp_cmd(`OMR_QPC_FLUSH, c.qp[0].qid);
    post(c, 0, w, 1'b1, m);
  endtask

  protected task ring_item(int unsigned k);
    if (k % 2 == 0 && k / 2 < n_raw) begin
      env.node[0].fw.ring_sq(rawq[k/2]);
      sb.note_progress();
    end else if (k % 2 == 1 && k / 2 < n_rc) begin
      ring(conns[k/2], 0);
    end
  endtask

  protected task post_item(int unsigned k, int unsigned r);
    if (k % 2 == 0 && k / 2 < n_raw) post_raw(rawq[k/2], r, k / 2);
    else if (k % 2 == 1 && k / 2 < n_rc) post_rc(conns[k/2], r);
  endtask

  protected task wait_round(int unsigned r);
    bit ok;
    env.wd.set_note($sformatf("round %0d: every CQE", r));
    sb.wait_all(stall_cycles, drain_cycles, ok);
    if (!ok) stalled_now($sformatf("round %0d: waiting for its CQEs", r));
  endtask

  virtual task body();
    omr_fw_agent fa = env.node[0].fw;
    omr_cq       cq;
    omr_frame    fr                                            [$];
    omr_pkt      p;
    int unsigned n_items = 2 * ((n_raw > n_rc) ? n_raw : n_rc);
    int unsigned n_udp_ok = 0;
    int unsigned n_raw_tx = 0;
    int          fd;
    info($sformatf(
         "pushed two-block WQEs: %0d raw queues from %0d, %0d connections, %0d rounds",
         n_raw,
         raw_first,
         n_rc,
         n_rounds
         ));
    for (int i = 0; i < 2; i++) begin
      make_cq(i, 0, 10, 1'b1, cq);
      make_cq(i, 1, 10, 1'b1, cq);
      make_regions(i, 1, 65536, 1, 1 << 20);
    end
    connect(n_rc, int'(`OMR_MTU_1024), 1'b0, 0, 1);
    for (int unsigned i = 0; i < n_raw; i++) begin
      omr_qp q = new();
      q.qid    = omr_tb_cfg_pkg::NUM_QP + raw_first + i;
      q.raw    = 1'b1;
      q.pd     = pd;
      q.sq_cqn = 16'd0;
      q.rq_cqn = 16'd0;
      fa.create_qp(q);
      model.add_raw_queue(0, q);
      rawq.push_back(q);
    end
    raw_mr =
        fa.register_region(RAW_VA, 64'(SLOT * n_raw * n_rounds), pd, 8'(1 << `OMR_KR_LOCAL_READ));
    env.enable();
    for (int unsigned r = 0; r < n_rounds && !stall_seen; r++) begin
      env.wd.set_note($sformatf("round %0d: pushes and doorbells", r));
      if (r % 2 == 0) begin
        for (int unsigned k = 0; k < n_items; k++) post_item(k, r);
        for (int unsigned k = 0; k < n_items; k++) ring_item(k);
      end else begin
        for (int unsigned k = 0; k < n_items; k++) begin
          post_item(k, r);
          ring_item(k);
        end
      end
      wait_round(r);
    end
    // Side file of the expected raw frames for the dump check (scapy: the asked checksums).
    fd = $fopen({env.node[0].pcap_path, ".raw"}, "w");
    if (check(fd != 0, "raw side file of A's dump opened")) begin
      foreach (raw_lines[i]) $fwrite(fd, "%s\n", raw_lines[i]);
      $fclose(fd);
    end
    drain_traffic("pushed raw and reliable WQEs");
    env.wait_core(2000);
    void'(check(
        model.raw_tx_exp[0].size() == 0,
        $sformatf(
            "%0d of %0d predicted raw frames not sent", model.raw_tx_exp[0].size(), n_raw_posted)
    ));
    foreach (model.raw_tx_what[0][i]) error({"raw frame not sent: ", model.raw_tx_what[0][i]});
    drain(tx[0], fr);
    foreach (fr[i]) begin
      p = omr_wire::parse(fr[i].data);
      if (!p.is_ipv4_udp || p.dport != 16'h1234) continue;
      n_raw_tx++;
      if (p.udp_csum_ok) n_udp_ok++;
    end
    void'(check(
        n_raw_tx == n_raw_posted && n_udp_ok == n_raw_tx,
        $sformatf(
            "A sent %0d raw frames (%0d posted), %0d with a correct UDP checksum",
            n_raw_tx,
            n_raw_posted,
            n_udp_ok)
    ));
    finish_e2e();
  endtask
endclass
