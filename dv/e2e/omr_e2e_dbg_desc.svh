// omr_e2e_dbg_desc: debug reads of descriptor cells under traffic, through the descriptor
// cache's register block (Descriptor cache chapter, Registers: DBG_CMD, DBG_STATUS, DBG_OWN,
// DBG_WIN, DBG_FEND, DBG_DATA). +qps connections (default 8) each send +msgs messages (default
// 24: Writes and Sends of one to four MTUs in 1 to 6 SGEs, so that WQEs of one and two blocks
// mix) from A, doorbells after batches of one to six posts; B posts a receive WQE (1 to 6 SGEs)
// for every Send before the traffic. The test keeps every block firmware wrote: each SQ block
// of A's QPs from the WQE given to the firmware agent and the model, each RQ block of B's QPs
// from B's ring right after the firmware agent wrote it. While traffic runs, and twice more
// after it, it reads every slot of the SQ cell of each of A's QPs (cell q mod CELLS) and of the
// RQ cell of each of B's QPs. Per read (the record and the block come from one pipeline
// operation): the result must be held (DBG_STATUS[1] set, [0] clear) within DBG_BOUND cycles
// of the command; when the record is valid and its owner tag is the queue's (q / CELLS) and
// start is not after end, end - start is at most SLOTS and the slot's block, when its index
// lies in [start, end), equals the block firmware wrote at that index. The test fails unless
// at least one block per connection was compared under traffic. The chapter says a debug read
// completes "within a few cycles under traffic" without a figure: DBG_BOUND (32 core_clk
// cycles, from the command write's completion to the completion of the status read that shows
// the result, so AXI4-Lite access time included) is this test's reading of it.
// With +window=1 (rc_dbg_desc_win_*) the same reads go through the observability block's debug
// window (Observability chapter, Debug window: targets 2 and 3, index {slot, cell}, the block
// in DBG_DATA words 0 to 15, the owner word, window and fill end in words 16 to 18), each
// answered without DBG_STATUS[1] and within that chapter's bound of 24 cycles: a status read
// issued more than 24 cycles after the command write's completion must not see busy.
// The Writes carry no immediate by default: a Write with immediate takes a receive WQE of B
// (Responder chapter), and the receive WQEs are sized for the Sends, receive WQE j for the
// j-th Send, so a Write with immediate before a Send would move that Send into a receive WQE
// sized for another one (OMR_ERR_LOC_LEN on B, both QPs to ERROR). +write_imm=1 makes 30% of
// the Writes Writes with immediate (the same random draws either way), so the Sends after one
// land in the wrong receive WQEs and some QPs go to ERROR with their flushes; the model
// predicts those errors, so the run checks the error and flush paths under debug reads
// (rc_dbg_desc_wimm_boot). +dbg=0 issues no debug read (a control run for a diagnosis: the
// per-connection compare check then fails by construction; no test line uses it).
class omr_e2e_dbg_desc extends omr_e2e_base;
  localparam int unsigned DBG_BOUND = 32;
  // Debug window targets 2 and 3: at most 24 cycles from the start of the read to the answer
  // (Observability chapter, Debug window, Priority and wait).
  localparam int unsigned WIN_BOUND = 24;
  // Cell arrays (Descriptor cache chapter, Parameters and ports).
`ifdef CFG_BOOT
  localparam int unsigned RQ_CELLS = 8;
  localparam int unsigned RQ_SLOTS = 4;
`else
  localparam int unsigned RQ_CELLS = 256;
  localparam int unsigned RQ_SLOTS = 4;
`endif
  localparam int unsigned SQ_CELLS = omr_tb_cfg_pkg::DESC_CELLS;
  localparam int unsigned SQ_SLOTS = omr_tb_cfg_pkg::DESC_SLOTS;

  typedef byte unsigned blk_t[$];

  int unsigned n_qps;
  int unsigned n_msgs;
  bit          window;
  bit          write_imm;
  bit          dbg_on;
  // Blocks firmware wrote, per node, queue and 16-bit ring index.
  blk_t        wrote         [2][int unsigned][int unsigned];
  bit          running;
  int unsigned n_reads;
  int unsigned n_cmp;
  int unsigned n_cmp_busy;
  int unsigned worst;
  int unsigned cmp_per_conn  [int unsigned];

  function new(string name, omr_env env);
    super.new(name, env);
    n_qps           = plusarg_int("qps", 8);
    n_msgs          = plusarg_int("msgs", 24);
    window          = plusarg_int("window", 0) != 0;
    write_imm       = plusarg_int("write_imm", 0) != 0;
    dbg_on          = plusarg_int("dbg", 1) != 0;
    max_outstanding = 16;
  endfunction

  // Message k's receive WQE (a Send at odd k) is receive WQE k / 2 of B's QP.
  task sender(omr_e2e_conn c);
    omr_wqe       w;
    omr_ref_msg   m;
    bit    [15:0] idx;
    byte unsigned b                 [$];
    int unsigned  batch = 0;
    int unsigned  lim = rng.range(1, 6);
    bit           imm;
    for (int unsigned k = 0; k < n_msgs; k++) begin
      if (k % 2 == 0) begin
        // The draw comes first, so the random sequence does not depend on +write_imm.
        imm = rng.chance(30) && write_imm;
        w   = write_wqe(c, 0, imm, rng.range(1, 4 * c.qp[0].mtu()), rng.range(1, 6), 1'b1);
      end else begin
        w = send_wqe(c, 0, rng.chance(30), 32'(c.recvs[1][k/2].cap), rng.range(1, 6), 1'b1);
      end
      w.flags |= 8'(1 << `OMR_WQF_SIGNALED);
      idx = c.qp[0].sq_pi;
      post(c, 0, w, 1'b0, m);
      w.to_bytes(b);
      for (int unsigned j = 0; j < w.nblocks(); j++)
        wrote[0][c.qp[0].qid][32'(16'(idx + 16'(j)))] =
            b[j*`OMR_BLK_BYTES : j*`OMR_BLK_BYTES+`OMR_BLK_BYTES-1];
      if (++batch >= lim || k == n_msgs - 1) begin
        ring(c, 0);
        batch = 0;
        lim   = rng.range(1, 6);
        env.wait_core(rng.range(0, 200));
      end
    end
  endtask

  static function bit same(const ref byte unsigned a[$], const ref byte unsigned b[$]);
    if (a.size() != b.size()) return 1'b0;
    foreach (a[i]) if (a[i] != b[i]) return 1'b0;
    return 1'b1;
  endfunction

  // One debug read of (array, cell_i, slot) on `node` for queue q, and its checks.
  task read_slot(int node, bit rq, int unsigned q, int unsigned slot, int unsigned conn);
    int unsigned        cells = rq ? RQ_CELLS : SQ_CELLS;
    int unsigned        slots = rq ? RQ_SLOTS : SQ_SLOTS;
    int unsigned        cell_i = q % cells;
    bit          [31:0] own;
    bit          [31:0] win;
    bit          [31:0] fend;
    byte unsigned       blk                                            [$];
    byte unsigned       exp_b                                          [$];
    int unsigned        cyc;
    bit                 ok;
    bit          [15:0] start;
    bit          [15:0] endi;
    bit          [15:0] d;
    bit          [15:0] i;
    bit                 busy = running;
    string              what = $sformatf(
        "%s %s cell %0d slot %0d (queue %0d)", env.node[node].label, rq ? "RQ" : "SQ", cell_i, slot, q
    );
    if (window) begin
      bit [31:0] data[32];
      bit [31:0] info;
      bit [31:0] st;
      env.node[node].fw.win_read(rq ? 3 : 2, 32'({8'(slot), 16'(cell_i)}), 4 * WIN_BOUND, data, info, st,
                                 cyc, ok);
      void'(check(ok && !st[1] && cyc <= WIN_BOUND, $sformatf(
                  "%s: debug window read answered, no error (DBG_STATUS 0x%08h), still busy %0d cycles after the command (bound %0d)",
                  what,
                  st,
                  cyc,
                  WIN_BOUND
                  )));
      blk.delete();
      for (int w = 0; w < 16; w++) for (int k = 0; k < 4; k++) blk.push_back(data[w][8*k+:8]);
      own  = data[16];
      win  = data[17];
      fend = data[18];
    end else begin
      env.node[node].fw.desc_dbg_read(rq, cell_i, slot, 4 * DBG_BOUND, own, win, fend, blk, cyc, ok);
      void'(check(ok && cyc <= DBG_BOUND, $sformatf(
                  "%s: debug read held after %0d cycles (bound %0d)%s", what, cyc, DBG_BOUND, ok ?
                      "" : ", not done"
                  )));
    end
    n_reads++;
    if (cyc > worst) worst = cyc;
    if (!own[31] || own[15:0] != 16'(q / cells)) return;
    start = win[15:0];
    endi  = win[31:16];
    d     = endi - start;
    if (d[15]) return;  // start after end: the window's blocks are in flight
    void'(check(32'(d) <= slots, $sformatf(
                "%s: window [%0d, %0d) of %0d blocks, at most %0d slots", what, start, endi, d, slots
                )));
    i = start + 16'((slot - (32'(start) % slots) + slots) % slots);
    if (16'(i - start) >= d) return;  // this slot holds no cached block
    if (!wrote[node].exists(q) || !wrote[node][q].exists(32'(i))) begin
      void'(check(1'b0, $sformatf("%s: caches block %0d, which firmware never wrote", what, i)));
      return;
    end
    exp_b = wrote[node][q][32'(i)];
    void'(check(same(blk, exp_b), $sformatf(
                "%s: block %0d differs from the one firmware wrote (word 0 0x%02h%02h%02h%02h, firmware 0x%02h%02h%02h%02h)",
                what,
                i,
                blk[3],
                blk[2],
                blk[1],
                blk[0],
                wrote[node][q][32'(i)][3],
                wrote[node][q][32'(i)][2],
                wrote[node][q][32'(i)][1],
                wrote[node][q][32'(i)][0]
                )));
    n_cmp++;
    if (busy) begin
      n_cmp_busy++;
      if (!cmp_per_conn.exists(conn)) cmp_per_conn[conn] = 0;
      cmp_per_conn[conn]++;
    end
  endtask

  task reader();
    int unsigned rounds_after = 0;
    if (!dbg_on) begin
      wait (!running);
      return;
    end
    while (running || rounds_after < 2) begin
      if (!running) rounds_after++;
      // Slot by slot over the connections, so that every connection is read early in a
      // round: through the debug window a round of every slot of every connection can take
      // longer than the traffic, and connection-by-connection order then left the last
      // connections without a read under traffic.
      for (int unsigned s = 0; s < SQ_SLOTS || s < RQ_SLOTS; s++)
      foreach (conns[c]) begin
        if (s < SQ_SLOTS) read_slot(0, 1'b0, conns[c].qp[0].qid, s, c);
        if (s < RQ_SLOTS) read_slot(1, 1'b1, conns[c].qp[1].qid, s, c);
      end
    end
  endtask

  virtual task body();
    omr_cq       cq;
    bit   [15:0] idx;
    byte unsigned b        [$];
    info($sformatf("descriptor cell debug reads: %0d connections x %0d messages", n_qps, n_msgs));
    setup_eq();
    for (int i = 0; i < 2; i++) begin
      make_cq(i, 0, 12, 1'b1, cq);
      make_cq(i, 1, 12, 1'b1, cq);
    end
    connect(n_qps, -1, 1'b0, 0, 1);
    make_regions(0, 2, 1 << 18, 0, 0);
    make_regions(1, 0, 0, 2, n_qps * n_msgs * 4 * omr_tb_cfg_pkg::MAX_MTU + (1 << 16));
    env.enable();
    foreach (conns[c]) begin
      omr_qp q = conns[c].qp[1];
      for (int unsigned k = 0; k < n_msgs / 2; k++) begin
        idx = q.rq_pi;
        post_recv_for(conns[c], 1, rng.range(1, 4 * q.mtu()), rng.range(1, 6), 1'b1);
        for (bit [15:0] j = idx; j != q.rq_pi; j++) begin
          env.node[1].mem.read_bytes(q.rq_block_addr(j), `OMR_BLK_BYTES, b);
          wrote[1][q.qid][32'(j)] = b;
        end
      end
      ring_rq(conns[c], 1);
    end
    running = 1'b1;
    fork
      begin
        foreach (conns[c]) begin
          automatic int unsigned cc = c;
          fork
            sender(conns[cc]);
          join_none
        end
        wait fork;
        drain_traffic("descriptor cell debug reads");
        running = 1'b0;
      end
      reader();
    join
    info($sformatf(
         "descriptor debug reads: %0d reads, %0d blocks compared (%0d under traffic), the longest %0d cycles",
         n_reads,
         n_cmp,
         n_cmp_busy,
         worst
         ));
    foreach (conns[c])
      void'(check(cmp_per_conn.exists(c), $sformatf(
                  "%s: at least one cached block compared under traffic", conns[c].name())));
    finish_e2e();
  endtask
endclass
