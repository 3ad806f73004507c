// omr_e2e_rd_fail_many (+test=rd_fail_many): more than four queues whose Reads fail placement
// at once, beside a queue that keeps running, all on one CQ (Requirements, Errors: the QP to
// ERROR and its WQEs flushed with error CQEs, other QPs keep running; DRAM structures: one CQE
// per WQE, in WQE order; Requester retransmission, Read-path limits: the Read gets the code,
// the WQE after it the code or OMR_ERR_FLUSH, and none with success after the Read's).
// +fail=N failing queues (default 6) and one more queue G, QPs 16 to 16+N on A to QPs 40 to
// 40+N on B (MTU +mtu_code, default 1024 bytes), every SQ CQE on A's CQ 0. Memory latency of
// both instances drawn from 10 to 60 cycles (unless +rd_lat or +wr_lat). Steps:
//   1. every queue posts one signaled one-packet Write; each completes with success;
//   2. each failing queue i posts a signaled Read of +len (3,000) bytes from B into a region
//      of A of its own, then a one-packet Write and a one-packet Send (B has a receive WQE
//      for it), and the N doorbells are rung back to back. The memory model answers the first
//      64 bytes of the local placement of the Read's first response (+where=first), of its
//      last response (last), or (mix, default) of the first for even i and the last for odd i,
//      with SLVERR (+resp=slverr), DECERR (decerr) or (mix, default) DECERR for i mod 3 = 2
//      and SLVERR otherwise: code OMR_ERR_AXI_SCATTER. B answers every request at once, and
//      with +hold=1 (default) link gates hold B's frames to the failing queues until each
//      holds its Read's responses and an ACK, then deliver them together, interleaved (every
//      queue's first frame, then every queue's second, ...);
//   3. G keeps posting signaled one-packet Writes (at most two outstanding), +writes (16) at
//      least and on until every failing queue has its three CQEs (at most 150).
// Checks: each failing queue's CQEs after its first Write: one per WQE in WQE order, the
// Read's status the code, the Write's the code or OMR_ERR_FLUSH, the Send's OMR_ERR_FLUSH, no
// success after the queue's error; G's CQEs all success in WQE order; no further CQE within
// +quiet (20,000) cycles; every failing QP in ERROR (or FLUSHED) with ERR_SYN the code, G and
// every QP of B READY; one QP error event per failing queue on A (compared by the scoreboard
// with the events the test declares) and none on B; B's memory holds every successful
// Write's bytes. The first wrong CQE of the run is named in an error of its own. Whether a
// failing Read's other responses are placed is not specified and not checked. Then a Write on
// another connection, checked by the scoreboard against the model.
class omr_e2e_rd_fail_many extends omr_e2e_rd_fail_base;
  localparam bit [63:0] VA_SRC = 64'h0000_6400_0000_0000;
  localparam bit [63:0] VA_BUF = 64'h0000_6500_0000_0000;
  localparam bit [63:0] VA_RD = 64'h0000_6600_0000_0000;
  localparam bit [63:0] VA_DST = 64'h0000_6700_0000_0000;
  localparam bit [63:0] VA_RCV = 64'h0000_6800_0000_0000;
  localparam int unsigned QA0 = 16;
  localparam int unsigned QB0 = 40;
  localparam int unsigned SLOT = 512;
  localparam int unsigned SRC_SLOTS = 32;
  localparam int unsigned G_SLOT0 = 32;
  localparam int unsigned G_MAX = 150;
  // Queues at most (the failing ones and G): B's Write slots 0 to 15 take their first Writes,
  // slots 16 to 31 the failing queues' second ones, G's further Writes from slot 32.
  localparam int unsigned MAX_Q = 16;

  int unsigned n_fail;
  int unsigned len;
  int unsigned mtu_code;
  int unsigned n_writes;
  int unsigned quiet;
  string       where;
  string       resp;
  bit          hold;

  function new(string name, omr_env env);
    super.new(name, env);
    n_fail   = plusarg_int("fail", 6);
    len      = plusarg_int("len", 3000);
    mtu_code = plusarg_int("mtu_code", int'(`OMR_MTU_1024));
    n_writes = plusarg_int("writes", 16);
    quiet    = plusarg_int("quiet", 20000);
    where    = plusarg_str("where", "mix");
    resp     = plusarg_str("resp", "mix");
    hold     = plusarg_int("hold", 1) != 0;
    if (where != "mix" && where != "first" && where != "last")
      error({"+where: unknown position ", where});
    if (resp != "mix" && resp != "slverr" && resp != "decerr")
      error({"+resp: unknown response ", resp});
    if (n_fail < 1 || n_fail >= MAX_Q) begin
      error($sformatf("+fail=%0d: 1 to %0d", n_fail, MAX_Q - 1));
      n_fail = 1;
    end
    if (n_writes > G_MAX) n_writes = G_MAX;
  endfunction

  virtual function void configure();
    super.configure();
    for (int i = 0; i < 2; i++) begin
      omr_axi_mem m = env.node[i].mem;
      m.rd_lat = plusarg_int("rd_lat", rng.range(10, 60));
      m.wr_lat = plusarg_int("wr_lat", rng.range(10, 60));
      info($sformatf(
           "%s memory: read latency %0d, write latency %0d", env.node[i].label, m.rd_lat, m.wr_lat
           ));
    end
  endfunction

  // B's answers to the failing queues, held by the gates until each holds the Read's npk
  // responses and at least one ACK and no frame has come for 300 cycles (at most 20,000),
  // then delivered together, interleaved: every queue's first held frame, then every queue's
  // second, and so on.
  task release_answers(const ref int gates[$], input int unsigned npk);
    int unsigned waited = 0;
    int unsigned stable = 0;
    int unsigned total = 0;
    int unsigned last_total = 0;
    bit          all = 1'b0;
    env.wd.set_note("B's answers to the failing queues held at the link");
    while (waited < 20000) begin
      all   = 1'b1;
      total = 0;
      foreach (gates[i]) begin
        if (env.link.gate_held(gates[i]) < npk + 1) all = 1'b0;
        total += env.link.gate_held(gates[i]);
      end
      stable     = (total != last_total) ? 0 : stable + 10;
      last_total = total;
      if (all && stable >= 300) break;
      env.wait_core(10);
      waited += 10;
    end
    void'(check(
        all,
        $sformatf(
            "B's answers to the %0d failing queues held (%0d frames, at least %0d each)",
            gates.size(),
            total,
            npk + 1)
    ));
    info($sformatf(
         "releasing %0d frames of B to the failing queues at cycle %0d", total, env.core.cycle));
    env.link.release_gates(gates);
    foreach (gates[i]) env.link.end_drop(gates[i]);
  endtask

  function bit fail_last(int unsigned i);
    return (where == "last") || (where == "mix" && i % 2 == 1);
  endfunction

  function bit [1:0] fail_resp(int unsigned i);
    if (resp == "decerr" || (resp == "mix" && i % 3 == 2)) return `OMR_AXI_RESP_DECERR;
    return `OMR_AXI_RESP_SLVERR;
  endfunction

  virtual task body();
    omr_fw_agent             fa = env.node[0].fw;
    omr_fw_agent             fb = env.node[1].fw;
    int unsigned             nq = n_fail + 1;
    int unsigned             g = n_fail;
    int unsigned             mtu = 256 << mtu_code;
    int unsigned             npk = (len + mtu - 1) / mtu;
    int unsigned             depth;
    bit               [ 7:0] code = `OMR_ERR_AXI_SCATTER;
    omr_cq                   cqb;
    omr_qp                   qa                          [    $];
    omr_qp                   qb                          [    $];
    omr_qp                   a;
    omr_qp                   b;
    omr_mr                   smr;
    omr_mr                   bmr;
    omr_mr                   dmr;
    omr_mr                   rmr;
    omr_mr                   vmr                         [    $];
    omr_mr                   mr;
    omr_wqe                  wq                          [MAX_Q] [$];
    bit               [15:0] idx                         [MAX_Q] [$];
    bit               [ 7:0] st                          [MAX_Q] [$];
    int unsigned             sts                         [MAX_Q] [$];
    int unsigned             slot                        [MAX_Q] [$];
    omr_wqe                  w;
    bit               [15:0] ix;
    byte unsigned            bytes                       [    $];
    bit                      ok;
    bit                      all_ok;
    bit                      failed_done;
    int unsigned             g_posted;
    omr_ref_exp_event        ev;
    int unsigned             waited;
    int                      gates                       [    $];

    info($sformatf(
         "%0d queues with failing Reads of %0d bytes (%s, %s) beside one running queue",
         n_fail,
         len,
         where,
         resp
         ));
    sb.pkts.ignore = 1'b1;
    setup_eq();
    fa.create_cq(0, 8, 0, cq_a);
    fb.create_cq(1, 7, 0, cqb);
    depth = omr_tb_cfg_pkg::RDREQ_ENTRIES / nq;
    if (depth > 16) depth = 16;
    for (int unsigned i = 0; i < nq; i++) begin
      make_pair(QA0 + i, QB0 + i, 3'(mtu_code), 24'h00_0100 + 24'(i << 12),
                24'h80_0000 + 24'(i << 12), depth, a, b);
      qa.push_back(a);
      qb.push_back(b);
    end

    // A: the source of the Writes and the Sends, one Read buffer per failing queue (guard
    // bytes). B: the Reads' source, the Writes' target (slots of 512 bytes), receive buffers.
    smr = fa.register_region(VA_SRC, 64'(SRC_SLOTS * SLOT), pd, 8'(1 << `OMR_KR_LOCAL_READ));
    fill_random(0, smr, VA_SRC, SRC_SLOTS * SLOT, bytes);
    bmr = fb.register_region(
        VA_RD,
        64'(n_fail * 8192 + 8192),
        pd,
        8'((1 << `OMR_KR_LOCAL_READ) | (1 << `OMR_KR_REMOTE_READ))
    );
    fill_random(1, bmr, VA_RD, n_fail * 8192 + 8192, bytes);
    dmr = fb.register_region(
        VA_DST,
        64'(32'((G_SLOT0 + G_MAX) * SLOT)),
        pd,
        8'((1 << `OMR_KR_REMOTE_WRITE) | (1 << `OMR_KR_LOCAL_WRITE))
    );
    rmr = fb.register_region(VA_RCV, 64'(n_fail * 1024), pd, 8'(1 << `OMR_KR_LOCAL_WRITE));
    for (int unsigned i = 0; i < n_fail; i++) begin
      longint unsigned        pa;
      bit              [63:0] va = VA_BUF + (64'(i) << 24);
      mr = fa.register_region(va, 64'(len + 8192), pd,
                              8'((1 << `OMR_KR_LOCAL_READ) | (1 << `OMR_KR_LOCAL_WRITE)));
      bytes.delete();
      repeat (len + 8192) bytes.push_back(GUARD_BYTE);
      mr.write_va(env.node[0].mem, va, bytes);
      vmr.push_back(mr);
      // The Read's bytes may be written into its buffer.
      bmr.read_va(env.node[1].mem, VA_RD + 64'(i * 8192) + 64'h40, len, bytes);
      allow_bytes(0, mr, va + 64'h80, bytes);
      pa = mr.va2pa(va + 64'h80 + (fail_last(i) ? 64'(32'((npk - 1) * mtu)) : 64'd0));
      void'(env.node[0].mem.add_err_range(pa, pa + 64, fail_resp(i), 1'b0, 1'b1));
      info($sformatf(
           "failing queue %0d (QP %0d): the %s response's placement answers %s",
           i,
           QA0 + i,
           fail_last(
               i
           ) ? "last" : "first",
           (fail_resp(
               i
           ) == `OMR_AXI_RESP_DECERR) ? "DECERR" : "SLVERR"
           ));
      w        = new();
      w.opcode = `OMR_WOP_RECV;
      w.wrid   = 64'h5243_0000_0000_0000 + 64'(i);
      w.add_sge(VA_RCV + 64'(i * 1024), 1024, rmr.key());
      fb.post_recv(qb[i], w, ix);
      fb.ring_rq(qb[i]);
      smr.read_va(env.node[0].mem, VA_SRC + 64'(32'(((16 + i) % SRC_SLOTS) * SLOT)), SMALL, bytes);
      allow_bytes(1, rmr, VA_RCV + 64'(i * 1024), bytes);
    end
    env.enable();

    fork
      collect();
    join_none

    // 1. One Write on every queue, each to B's slot i.
    for (int unsigned i = 0; i < nq; i++) begin
      w = small_wqe(
          1'b0,
          smr,
          VA_SRC + 64'(32'((i % SRC_SLOTS) * SLOT)),
          dmr,
          VA_DST + 64'(i * SLOT),
          64'h5731_0000_0000_0000 + 64'(i)
      );
      smr.read_va(env.node[0].mem, VA_SRC + 64'(32'((i % SRC_SLOTS) * SLOT)), SMALL, bytes);
      allow_bytes(1, dmr, VA_DST + 64'(i * SLOT), bytes);
      fa.post_send(qa[i], w, 1'b0, ix);
      fa.ring_sq(qa[i]);
      wq[i].push_back(w);
      idx[i].push_back(ix);
      st[i].push_back(`OMR_ERR_NONE);
      sts[i].push_back(ST_ONE);
      slot[i].push_back(i);
    end
    for (int unsigned i = 0; i < nq; i++)
      wait_cqes(QA0 + i, 1, cqe_wait, $sformatf("the first Write of QP %0d", QA0 + i), ok);

    // 2. The failing queues' Read, Write and Send, rung back to back.
    for (int unsigned i = 0; i < n_fail; i++) begin
      w = rd_wqe(
          bmr,
          VA_RD + 64'(i * 8192) + 64'h40,
          vmr[i],
          VA_BUF + (64'(i) << 24) + 64'h80,
          len,
          64'h5244_0000_0000_0000 + 64'(i)
      );
      wq[i].push_back(w);
      st[i].push_back(code);
      sts[i].push_back(ST_ONE);
      w = small_wqe(
          1'b0,
          smr,
          VA_SRC + 64'(32'(((16 + i) % SRC_SLOTS) * SLOT)),
          dmr,
          VA_DST + 64'(32'((16 + i) * SLOT)),
          64'h5732_0000_0000_0000 + 64'(i)
      );
      smr.read_va(env.node[0].mem, VA_SRC + 64'(32'(((16 + i) % SRC_SLOTS) * SLOT)), SMALL, bytes);
      allow_bytes(1, dmr, VA_DST + 64'(32'((16 + i) * SLOT)), bytes);
      wq[i].push_back(w);
      st[i].push_back(code);
      sts[i].push_back(ST_OR_FLUSH);
      w = small_wqe(
          1'b1,
          smr,
          VA_SRC + 64'(32'(((16 + i) % SRC_SLOTS) * SLOT)),
          null,
          0,
          64'h5345_0000_0000_0000 + 64'(i)
      );
      wq[i].push_back(w);
      st[i].push_back(`OMR_ERR_FLUSH);
      sts[i].push_back(ST_ONE);
      for (int k = 1; k < 4; k++) begin
        fa.post_send(qa[i], wq[i][k], 1'b0, ix);
        idx[i].push_back(ix);
      end
    end
    for (int unsigned i = 0; i < n_fail; i++) begin
      ev = new(
          0,
          `OMR_AEV_QP_ERROR,
          code,
          32'(QA0 + i),
          $sformatf(
              "QP error of the Read placement failure of QP %0d", QA0 + i
          )
      );
      model.events.push_back(ev);
    end
    if (hold)
      for (int unsigned i = 0; i < n_fail; i++)
        gates.push_back(env.link.add_gate(1, QA0 + i, omr_link_model::DROP_ANY));
    env.wd.set_note("the failing queues' CQEs beside G's Writes");
    fork
      begin
        for (int unsigned i = 0; i < n_fail; i++) fa.ring_sq(qa[i]);
        if (hold) release_answers(gates, npk);
      end
      begin
        // 3. G's Writes, at most two outstanding.
        g_posted = 0;
        waited   = 0;
        while (g_posted < G_MAX && waited < cqe_wait) begin
          failed_done = 1'b1;
          for (int unsigned i = 0; i < n_fail; i++) if (n_got(QA0 + i) < 4) failed_done = 1'b0;
          if (g_posted >= n_writes && failed_done) break;
          if (g_posted + 1 - n_got(QA0 + g) < 2) begin
            int unsigned s = G_SLOT0 + g_posted;
            w = small_wqe(
                1'b0,
                smr,
                VA_SRC + 64'(32'((s % SRC_SLOTS) * SLOT)),
                dmr,
                VA_DST + 64'(s * SLOT),
                64'h5747_0000_0000_0000 + 64'(g_posted)
            );
            smr.read_va(env.node[0].mem, VA_SRC + 64'(32'((s % SRC_SLOTS) * SLOT)), SMALL, bytes);
            allow_bytes(1, dmr, VA_DST + 64'(s * SLOT), bytes);
            fa.post_send(qa[g], w, 1'b0, ix);
            fa.ring_sq(qa[g]);
            wq[g].push_back(w);
            idx[g].push_back(ix);
            st[g].push_back(`OMR_ERR_NONE);
            sts[g].push_back(ST_ONE);
            slot[g].push_back(s);
            g_posted++;
            waited = 0;
          end else begin
            env.wait_core(8);
            waited += 8;
          end
        end
        info($sformatf("G (QP %0d) posted %0d Writes after its first", QA0 + g, g_posted));
      end
    join
    for (int unsigned i = 0; i < n_fail; i++)
      wait_cqes(QA0 + i, 4, cqe_wait, $sformatf("the CQEs of failing QP %0d", QA0 + i), ok);
    wait_cqes(QA0 + g, 1 + g_posted, cqe_wait, "G's CQEs", ok);

    // No further CQE within quiet cycles.
    env.wd.set_note("quiet period");
    waited = 0;
    while (waited < quiet) begin
      int unsigned n0 = got.size();
      env.wait_core(100);
      waited = (got.size() != n0) ? 0 : waited + 100;
    end
    collecting = 1'b0;
    env.wait_core(20);

    // Checks.
    all_ok = 1'b1;
    for (int unsigned i = 0; i < nq; i++)
      if (!check_stream(
              QA0 + i,
              0,
              wq[i],
              idx[i],
              st[i],
              sts[i],
              (i == g) ? "running queue G," : $sformatf(
                  "failing queue %0d,", i)
          ))
        all_ok = 1'b0;
    void'(check(all_ok, "every queue's CQEs one per WQE, in WQE order, with the expected status"));
    first_wrong();
    for (int unsigned i = 0; i < nq; i++) begin
      check_state(0, QA0 + i, i != g, code);
      check_state(1, QB0 + i, 1'b0, 8'h00);
    end
    // B's memory holds every successful Write (the first Write of each queue, G's Writes).
    for (int unsigned i = 0; i < nq; i++) begin
      foreach (slot[i][k]) begin
        byte unsigned exp[$];
        smr.read_va(env.node[0].mem, VA_SRC + 64'(32'((slot[i][k] % SRC_SLOTS) * SLOT)), SMALL,
                    exp);
        void'(compare_va(
            1,
            dmr,
            VA_DST + 64'(slot[i][k] * SLOT),
            exp,
            $sformatf(
                "B's bytes of QP %0d's Write %0d", QA0 + i, k)
        ));
      end
    end
    other_qp();
    finish_e2e();
  endtask
endclass
