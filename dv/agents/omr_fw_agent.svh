// omr_fw_agent: the firmware of one instance, on its AXI4-Lite port (omr_axil_driver) and its
// DRAM (the memory model's backdoor). It mirrors the register header sw/omr_regs.h and follows
// the Integration guide's bring-up sequence, the Register map and the DRAM structures
// chapters, and the unit chapters of the blocks it programs: Doorbell scheduler (queue table),
// Completion unit (CQ table) and RX parser (drop counters).
class omr_fw_agent extends omr_component;
  omr_axil_driver axil;
  omr_axi_mem mem;
  omr_dram_alloc dram;
  virtual omr_clk_if core;
  int node;
  // Bring-up values (Register map, global registers)
  bit [47:0] mac;
  bit [31:0] ip;
  bit [15:0] udp_port = `OMR_UDP_PORT_RESET;
  bit [7:0] ttl = 8'd64;
  bit [31:0] tick = 32'd400;
  bit [7:0] ack_every;
  bit [19:0] dma_weights = 20'h11111;
  bit [7:0] irq_mask = 8'hFF;
  int unsigned key_count = 64;
  longint unsigned ctx_base;
  longint unsigned key_base;
  int unsigned status_timeout = 200000;
  int unsigned poll_interval = 8;
  // QP creation with the fewest register accesses (create_qp): for a test that creates many
  // QPs while no other thread issues QP commands on this port.
  bit lean_create = 1'b0;
  // Objects created
  omr_qp qps[int unsigned];
  omr_cq cqs[int unsigned];
  omr_mr mrs[int unsigned];
  int unsigned next_key_index = 1;
  longint unsigned last_db_cycle;  // core_clk cycle the last SQ doorbell was taken

  function new(string name, omr_component parent, int node, omr_axil_driver axil, omr_axi_mem mem,
               virtual omr_clk_if core);
    super.new(name, parent);
    this.node = node;
    this.axil = axil;
    this.mem  = mem;
    this.core = core;
    dram      = new();
  endfunction

  // ---------------------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------------------
  // Address of a global register.
  static function bit [23:0] greg(bit [11:0] off);
    return `OMR_RB_GLOBAL | 24'(off);
  endfunction

  task wr(bit [23:0] addr, bit [31:0] data);
    axil.write32(addr, data);
  endtask

  task rd(bit [23:0] addr, output bit [31:0] data);
    axil.read32(addr, data);
  endtask

  task wait_cycles(int unsigned n);
    repeat (n) @(posedge core.clk);
  endtask

  // Reads a register and checks its value under a mask.
  task rd_check(bit [23:0] addr, bit [31:0] exp, string what, bit [31:0] mask = '1);
    bit [31:0] v;
    rd(addr, v);
    void'(check(
        (v & mask) == (exp & mask),
        $sformatf(
            "%s (0x%06h) reads 0x%08h, expected 0x%08h", what, addr, v & mask, exp & mask)
    ));
  endtask

  // ---------------------------------------------------------------------------------------
  // Bring-up (Integration guide, Bring-up sequence, steps 1 and 2; enable() is step 4)
  // ---------------------------------------------------------------------------------------
  task bring_up();
    bit          [31:0] v;
    int unsigned        n = 0;
    axil.init();
    // Step 1: STATUS[0] once every unit finished its reset sweep.
    forever begin
      rd(greg(`OMR_R_STATUS), v);
      if (v[0]) break;
      n += poll_interval;
      if (n >= status_timeout) begin
        error($sformatf("STATUS[0] still 0 after %0d cycles", n));
        break;
      end
      wait_cycles(poll_interval);
    end
    info($sformatf("STATUS[0] set after about %0d cycles of polling", n));
    rd_check(greg(`OMR_R_ID), `OMR_ID_VALUE, "ID");
    rd_check(greg(`OMR_R_VERSION), `OMR_VERSION_VALUE, "VERSION");
    rd_check(greg(`OMR_R_CFG0), cfg0_expected(), "CFG0");
    rd_check(greg(`OMR_R_CFG1), cfg1_expected(), "CFG1");
    rd_check(greg(`OMR_R_CFG2), cfg2_expected(), "CFG2");
    rd_check(greg(`OMR_R_CFG3), cfg3_expected(), "CFG3");
    // Step 2: DRAM tables and global registers.
    ctx_base =
        dram.alloc(64'(omr_tb_cfg_pkg::NUM_QP + omr_tb_cfg_pkg::NUM_RAW) * `OMR_CTX_BYTES, 4096);
    key_base = dram.alloc(64'(key_count) * `OMR_KEY_BYTES, 4096);
    wr(greg(`OMR_R_MAC_LO), mac[31:0]);
    wr(greg(`OMR_R_MAC_HI), 32'(mac[47:32]));
    wr(greg(`OMR_R_IP), ip);
    wr(greg(`OMR_R_UDP_PORT), 32'(udp_port));
    wr(greg(`OMR_R_TTL), 32'(ttl));
    wr(greg(`OMR_R_TICK), tick);
    wr(greg(`OMR_R_ACK_EVERY), 32'(ack_every));
    wr(greg(`OMR_R_CTX_BASE_LO), ctx_base[31:0]);
    wr(greg(`OMR_R_CTX_BASE_HI), 32'(ctx_base[47:32]));
    wr(greg(`OMR_R_KEY_BASE_LO), key_base[31:0]);
    wr(greg(`OMR_R_KEY_BASE_HI), 32'(key_base[47:32]));
    wr(greg(`OMR_R_KEY_COUNT), key_count);
    wr(greg(`OMR_R_DMA_WEIGHTS), 32'(dma_weights));
    wr(greg(`OMR_R_IRQ_MASK), 32'(irq_mask));
    rd_check(greg(`OMR_R_MAC_LO), mac[31:0], "MAC_LO read back");
    rd_check(greg(`OMR_R_CTX_BASE_LO), ctx_base[31:0], "CTX_BASE_LO read back");
    rd_check(greg(`OMR_R_KEY_COUNT), key_count, "KEY_COUNT read back", 32'hFF_FFFF);
  endtask

  task enable();
    wr(greg(`OMR_R_CTRL), 32'h1);
  endtask

  // CFG0..CFG3 of the configuration (Register map, global registers).
  static function bit [31:0] cfg0_expected();
    return {
      8'(omr_tb_cfg_pkg::MAX_MTU / 256),
      8'(omr_tb_cfg_pkg::NUM_RAW),
      8'($clog2(omr_tb_cfg_pkg::NUM_QP)),
      8'(omr_tb_cfg_pkg::KEEP_W)
    };
  endfunction

  static function bit [31:0] cfg1_expected();
    return {
      12'(omr_tb_cfg_pkg::CTX_ROB), 4'(omr_tb_cfg_pkg::CTX_WAYS), 16'(omr_tb_cfg_pkg::CTX_ENTRIES)
    };
  endfunction

  static function bit [31:0] cfg2_expected();
    return {
      12'(omr_tb_cfg_pkg::KEY_ENTRIES),
      4'(omr_tb_cfg_pkg::DESC_SLOTS),
      16'(omr_tb_cfg_pkg::DESC_CELLS)
    };
  endfunction

  static function bit [31:0] cfg3_expected();
    return {
      8'($clog2(omr_tb_cfg_pkg::RXBUF_BYTES)),
      8'($clog2(omr_tb_cfg_pkg::TXBUF_BYTES)),
      16'(omr_tb_cfg_pkg::NUM_CQ)
    };
  endfunction

  // ---------------------------------------------------------------------------------------
  // Completion queues
  // ---------------------------------------------------------------------------------------
  task create_cq(int unsigned cqn, int unsigned log_n, int unsigned vec, output omr_cq cq);
    cq       = new();
    cq.cqn   = cqn;
    cq.log_n = log_n;
    cq.vec   = vec;
    cq.base  = dram.alloc(64'(1 << log_n) * `OMR_CQE_BYTES, 4096);
    mem.fill(cq.base, (1 << log_n) * `OMR_CQE_BYTES, 8'h00);
    cqs[cqn] = cq;
    cq_table_write(cq);
  endtask

  // Completion unit chapter, Registers: staging registers, then CQ_CMD CREATE (enabled, vector
  // cq.vec, consumer and producer index 0); READ loads the entry back for a check.
  localparam bit [11:0] CQ_R_CMD = 12'h000;
  localparam bit [11:0] CQ_R_NUM = 12'h004;
  localparam bit [11:0] CQ_R_BASE_LO = 12'h008;
  localparam bit [11:0] CQ_R_BASE_HI = 12'h00C;
  localparam bit [11:0] CQ_R_CFG = 12'h010;
  localparam bit [11:0] CQ_R_PI = 12'h014;
  localparam bit [11:0] CQ_R_CI = 12'h018;
  localparam bit [1:0] CQ_CMD_CREATE = 2'd1;
  localparam bit [1:0] CQ_CMD_READ = 2'd2;

  static function bit [23:0] cqreg(bit [11:0] off);
    return `OMR_RB_CQ | 24'(off);
  endfunction

  task cq_table_write(omr_cq cq);
    bit [31:0] cfg = 32'(cq.log_n & 5'h1F) | (32'(cq.vec & 3'h7) << 8) | (32'h1 << 16);
    wr(cqreg(CQ_R_NUM), cq.cqn);
    wr(cqreg(CQ_R_BASE_LO), cq.base[31:0]);
    wr(cqreg(CQ_R_BASE_HI), 32'(cq.base[47:32]));
    wr(cqreg(CQ_R_CFG), cfg);
    wr(cqreg(CQ_R_PI), 0);
    wr(cqreg(CQ_R_CI), 0);
    wr(cqreg(CQ_R_CMD), 32'(CQ_CMD_CREATE));
    // Read the entry back.
    wr(cqreg(CQ_R_BASE_LO), 0);
    wr(cqreg(CQ_R_CFG), 0);
    wr(cqreg(CQ_R_CMD), 32'(CQ_CMD_READ));
    rd_check(cqreg(CQ_R_BASE_LO), cq.base[31:0], $sformatf("CQ %0d base after READ", cq.cqn));
    rd_check(cqreg(CQ_R_CFG), cfg, $sformatf("CQ %0d configuration after READ", cq.cqn),
             32'h1_071F);
  endtask

  // Tells the completion unit how far firmware has consumed (CQ doorbell, +0).
  task cq_doorbell(omr_cq cq);
    wr(`OMR_RB_CQDB + 24'(8 * cq.cqn), 32'(cq.ci));
  endtask

  task cq_arm(omr_cq cq);
    wr(`OMR_RB_CQDB + 24'(8 * cq.cqn) + 24'd4, 32'h1);
  endtask

  // Non-blocking: the entry at the consumer index if its phase is the expected one.
  function bit cq_peek(omr_cq cq, output omr_cqe e);
    byte unsigned b[$];
    mem.read_bytes(cq.entry_addr(cq.ci), `OMR_CQE_BYTES, b);
    e = null;
    if (b[`OMR_CQE_PHASE_BYTE][7] != cq.phase) return 1'b0;
    e       = new();
    e.cqn   = cq.cqn;
    e.index = cq.ci;
    e.from_bytes(b);
    return 1'b1;
  endfunction

  // Polls the CQ (phase bit) until an entry arrives or timeout cycles pass; consumes it and
  // rings the CQ doorbell. e is null on a time-out.
  task poll_cq(omr_cq cq, output omr_cqe e, input int unsigned timeout = 100000);
    int unsigned n = 0;
    e = null;
    while (!cq_peek(
        cq, e
    )) begin
      if (n >= timeout) return;
      wait_cycles(poll_interval);
      n += poll_interval;
    end
    cq.advance();
    info(e.convert2string(), 2);
    cq_doorbell(cq);
  endtask

  // ---------------------------------------------------------------------------------------
  // Memory regions (key table entries and page lists through the backdoor)
  // ---------------------------------------------------------------------------------------
  // A region of n bytes at virtual address va. Paged: every 4 KB page is placed separately
  // (pages in a shuffled order), with a page list; otherwise one contiguous range at an offset
  // that keeps va's alignment within 4 KB.
  // key_index and tag, when not negative, fix the key (tests that need a known rkey).
  function omr_mr register_region(bit [63:0] va, bit [63:0] n, bit [15:0] pd, bit [7:0] rights,
                                  bit paged = 1'b0, int key_index = -1, int tag = -1);
    omr_mr           mr = new();
    byte unsigned    e          [$];
    int unsigned     npages;
    longint unsigned base;
    if (key_index >= 0) begin
      mr.index = key_index;
    end else begin
      mr.index = next_key_index;
      next_key_index++;
    end
    mr.tag    = (tag >= 0) ? 8'(tag) : rng.next_byte();
    mr.va     = va;
    mr.len    = n;
    mr.pd     = pd;
    mr.rights = rights;
    mr.paged  = paged;
    if (mr.index >= key_count) error("key table full");
    if (!paged) begin
      base  = dram.alloc(n + 4096, 4096);
      mr.pa = base + (va & 64'hFFF);
    end else begin
      npages       = int'(((va + n + 4095) >> 12) - (va >> 12));
      mr.page_list = dram.alloc(64'(npages) * `OMR_PLE_BYTES, 64);
      for (int i = 0; i < npages; i++) begin
        // A gap page between pages so that no two virtual neighbours are physical ones.
        void'(dram.alloc(4096 * rng.range(1, 3), 4096));
        mr.pages.push_back(dram.alloc(4096, 4096));
      end
      for (int i = 0; i < npages; i++) mem.write64(mr.page_list + 8 * i, 64'(mr.pages[i]));
    end
    mr.entry_bytes(e);
    mem.write_bytes(key_base + 64'(mr.index) * `OMR_KEY_BYTES, e);
    mrs[mr.index] = mr;
    return mr;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Queue pairs
  // ---------------------------------------------------------------------------------------
  // QP command on queue qid (Register map, QP commands); checks QP_STATUS[0] is clear.
  task qp_cmd(bit [2:0] cmd, int unsigned qid, bit [31:0] data = 0);
    bit [31:0] st;
    wr(greg(`OMR_R_QP_QID), qid);
    wr(greg(`OMR_R_QP_DATA), data);
    wr(greg(`OMR_R_QP_CMD), 32'(cmd));
    rd(greg(`OMR_R_QP_STATUS), st);
    void'(check(!st[0], $sformatf("QP command %0d on queue %0d: QP_STATUS[0] set", cmd, qid)));
  endtask

  // READ: the context line as the context cache holds it, through QP_LINE.
  task qp_read_line(int unsigned qid, output bit [`OMR_CTX_LINE_W-1:0] line);
    bit [31:0] w;
    qp_cmd(`OMR_QPC_READ, qid);
    for (int i = 0; i < 32; i++) begin
      rd(greg(`OMR_R_QP_LINE + 12'(4 * i)), w);
      line[32*i+:32] = w;
    end
  endtask

  // Creates a QP (Register map, firmware sequence): rings, context line in DRAM, INVAL,
  // scheduler queue entry, ACCEPT 1.
  task create_qp(omr_qp q, int unsigned cls = 0);
    byte unsigned b[$];
    if (q.sq_base == 0) q.sq_base = dram.alloc(64'(1 << q.sq_log) * `OMR_BLK_BYTES, 4096);
    if (q.rq_base == 0) begin
      // The ring the agent allocates holds as many receive WQEs at the queue's stride as it
      // has blocks at rq_log: rq_log is widened by the stride code (at most 2^16 blocks).
      if (!q.raw)
        q.rq_log = 5'((int'(q.rq_log) + int'(q.rq_stride_code()) > 16) ? 16 :
                                int'(q.rq_log) + int'(q.rq_stride_code()));
      q.rq_base = dram.alloc(64'(1 << q.rq_log) * `OMR_BLK_BYTES, 4096);
    end
    mem.fill(q.sq_base, (1 << q.sq_log) * `OMR_BLK_BYTES, 8'h00);
    mem.fill(q.rq_base, (1 << q.rq_log) * `OMR_BLK_BYTES, 8'h00);
    q.context_bytes(b);
    mem.write_bytes(ctx_base + 64'(q.qid) * `OMR_CTX_BYTES, b);
    if (lean_create) begin
      bit [31:0] st;
      // INVAL takes no QP_DATA; ACCEPT finds QP_QID still set and leaves QP_STATUS as the
      // INVAL's check read it (it does not go to the context cache).
      wr(greg(`OMR_R_QP_QID), q.qid);
      wr(greg(`OMR_R_QP_CMD), 32'(`OMR_QPC_INVAL));
      rd(greg(`OMR_R_QP_STATUS), st);
      void'(check(
          !st[0], $sformatf("QP command %0d on queue %0d: QP_STATUS[0] set", `OMR_QPC_INVAL, q.qid)
      ));
      sched_queue_setup(q.qid, cls);
      wr(greg(`OMR_R_QP_DATA), 32'h1);
      wr(greg(`OMR_R_QP_CMD), 32'(`OMR_QPC_ACCEPT));
    end else begin
      qp_cmd(`OMR_QPC_INVAL, q.qid);
      sched_queue_setup(q.qid, cls);
      qp_cmd(`OMR_QPC_ACCEPT, q.qid, 32'h1);
    end
    qps[q.qid] = q;
  endtask

  // Doorbell scheduler chapter, Registers: QT_QID, QT_DATA (burst, class, enable), QT_CMD 1
  // writes the entry; QT_CMD 0 reads it back into QT_RESULT for a check.
  localparam bit [11:0] SCHED_R_QT_QID = 12'h040;
  localparam bit [11:0] SCHED_R_QT_DATA = 12'h044;
  localparam bit [11:0] SCHED_R_QT_CMD = 12'h048;
  localparam bit [11:0] SCHED_R_QT_RESULT = 12'h04C;
  int unsigned sched_burst = 16;

  task sched_queue_setup(int unsigned qid, int unsigned cls);
    bit [31:0] r;
    bit [31:0] d = 32'(sched_burst & 8'hFF) | (32'(cls & 2'h3) << 8) | (32'h1 << 16);
    wr(`OMR_RB_SCHED | 24'(SCHED_R_QT_QID), qid);
    wr(`OMR_RB_SCHED | 24'(SCHED_R_QT_DATA), d);
    wr(`OMR_RB_SCHED | 24'(SCHED_R_QT_CMD), 32'h1);
    wr(`OMR_RB_SCHED | 24'(SCHED_R_QT_CMD), 32'h0);
    rd(`OMR_RB_SCHED | 24'(SCHED_R_QT_RESULT), r);
    void'(check(
        r[26] && r[25:24] == 2'(cls) && r[23:16] == 8'(sched_burst),
        $sformatf(
            "scheduler entry of queue %0d reads back 0x%08h", qid, r)
    ));
  endtask

  // Writes a WQE's blocks into the SQ ring at the producer index (DRAM first, always) and,
  // with push, also writes its first block to the queue's push window. Returns the SQ index
  // of the WQE. The doorbell is separate (ring_sq).
  task post_send(omr_qp q, omr_wqe w, bit push, output bit [15:0] idx);
    byte unsigned b  [$];
    byte unsigned blk[$];
    w.to_bytes(b);
    idx = q.sq_pi;
    for (int unsigned k = 0; k < w.nblocks(); k++) begin
      blk = b[k*`OMR_BLK_BYTES : k*`OMR_BLK_BYTES+`OMR_BLK_BYTES-1];
      mem.write_bytes(q.sq_block_addr(q.sq_pi + 16'(k)), blk);
    end
    if (push) begin
      blk = b[0 : `OMR_BLK_BYTES-1];
      push_block(q.qid, idx, blk);
    end
    q.sq_pi += 16'(w.nblocks());
    info($sformatf("QP %0d SQ[%0d] %s%s", q.qid, idx, w.convert2string(), push ? " pushed" : ""),
         2);
  endtask

  // WQE push window (Register map): 16 words of the block, then its SQ index.
  task push_block(int unsigned qid, bit [15:0] idx, const ref byte unsigned blk[$]);
    bit [23:0] base = `OMR_RB_PUSH + 24'(`OMR_PUSH_STRIDE * qid);
    for (int i = 0; i < 16; i++)
      wr(base + 24'(4 * i), {blk[4*i+3], blk[4*i+2], blk[4*i+1], blk[4*i]});
    wr(base + `OMR_PUSH_IDX_OFF, 32'(idx));
  endtask

  task ring_sq(omr_qp q);
    wr(`OMR_RB_SQDB + 24'(4 * q.qid), 32'(q.sq_pi));
    last_db_cycle = axil.last_wr_cycle;
  endtask

  // Writes a receive WQE at the RQ producer index and advances it by the queue's stride (a raw
  // queue: by the WQE's own block count), as the driver's omr_post_recv does. A WQE longer
  // than the stride is a test error (the responder would fail it as a bad WQE).
  task post_recv(omr_qp q, omr_wqe w, output bit [15:0] idx);
    byte unsigned b                                                         [$];
    byte unsigned blk                                                       [$];
    int unsigned  step = (q.rq_stride() == 0) ? w.nblocks() : q.rq_stride();
    w.to_bytes(b);
    idx = q.rq_pi;
    if (w.nblocks() > step) begin
      error($sformatf(
            "receive WQE of %0d blocks on queue %0d, above its RQ stride of %0d",
            w.nblocks(),
            q.qid,
            step
            ));
    end
    for (int unsigned k = 0; k < w.nblocks(); k++) begin
      blk = b[k*`OMR_BLK_BYTES : k*`OMR_BLK_BYTES+`OMR_BLK_BYTES-1];
      mem.write_bytes(q.rq_block_addr(q.rq_pi + 16'(k)), blk);
    end
    q.rq_pi += 16'(step);
  endtask

  task ring_rq(omr_qp q);
    wr(`OMR_RB_RQDB + 24'(4 * q.qid), 32'(q.rq_pi));
  endtask

  // ---------------------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------------------
  // Waits for irq[vec] (level) up to timeout cycles, then clears the vector in IRQ_STATUS.
  // Returns 0 on a time-out.
  task wait_irq(int unsigned vec, int unsigned timeout, output bit got);
    int unsigned n = 0;
    got = 1'b0;
    while (!axil.vif.irq[vec]) begin
      if (n >= timeout) return;
      @(posedge core.clk);
      n++;
    end
    got = 1'b1;
    wr(greg(`OMR_R_IRQ_STATUS), 32'(1) << vec);
  endtask

  // ---------------------------------------------------------------------------------------
  // RX parser counters (RX parser chapter, Drop reasons and Register block)
  // ---------------------------------------------------------------------------------------
  // Reason names by code 1 to 13.
  static function void drop_reasons(ref string r[$]);
    r = '{
        "BUF_FULL",
        "MAC_ERR",
        "BAD_CRC",
        "BAD_IPCSUM",
        "BAD_UDPCSUM",
        "MALFORMED",
        "IP_UNSUP",
        "WRONG_DST",
        "QPN",
        "RAW_DIS",
        "TOO_LONG",
        "CLASS_FULL",
        "DISABLED"
    };
  endfunction

  // DROP_r (0x040 + 4r) by reason name, PASS_REQ (0x010), PASS_ACK (0x014), PASS_RAW (0x018)
  // as "PASS_REQ" and so on, and LOG_COUNT (0x01C).
  task rx_drop_counters(output int unsigned cnt[string]);
    string        r [$];
    bit    [31:0] v;
    drop_reasons(r);
    foreach (r[i]) begin
      rd(`OMR_RB_RXP | 24'(12'h040 + 12'(4 * (i + 1))), v);
      cnt[r[i]] = v;
    end
    rd(`OMR_RB_RXP | 24'h010, v);
    cnt["PASS_REQ"] = v;
    rd(`OMR_RB_RXP | 24'h014, v);
    cnt["PASS_ACK"] = v;
    rd(`OMR_RB_RXP | 24'h018, v);
    cnt["PASS_RAW"] = v;
    rd(`OMR_RB_RXP | 24'h01C, v);
    cnt["LOG_COUNT"] = v;
  endtask

  // ---------------------------------------------------------------------------------------
  // Observability counters (Observability chapter, Registers: SEL0..63, SNAPSHOT, SNAP0..63)
  // ---------------------------------------------------------------------------------------
  // Counter i counts event number ev (16 * unit + bit, Register map, Unit blocks).
  task ctr_select(int unsigned i, int unsigned ev);
    wr(`OMR_RB_OBS | 24'(12'(4 * i)), 32'(ev & 8'hFF));
  endtask

  // One write of SNAPSHOT: all 64 counters copied to their snapshots and cleared.
  task ctr_snapshot();
    wr(`OMR_RB_OBS | 24'h100, 32'h1);
  endtask

  // Counter i's snapshot, 48 bits from its two words.
  task ctr_read(int unsigned i, output longint unsigned v);
    bit [31:0] lo;
    bit [31:0] hi;
    rd(`OMR_RB_OBS | 24'(12'h200 + 12'(8 * i)), lo);
    rd(`OMR_RB_OBS | 24'(12'h204 + 12'(8 * i)), hi);
    v = {16'h0, hi[15:0], lo};
  endtask

  // ---------------------------------------------------------------------------------------
  // Event ring status (Completion unit chapter, Registers: EQ_STATUS, W1C)
  // ---------------------------------------------------------------------------------------
  task eq_status(output bit [31:0] st);
    rd(`OMR_RB_CQ | 24'h094, st);
  endtask

  task eq_status_clear(bit [31:0] bits);
    wr(`OMR_RB_CQ | 24'h094, bits);
  endtask

  // ---------------------------------------------------------------------------------------
  // Debug reads of the descriptor cache and the key unit (their chapters, Registers)
  // ---------------------------------------------------------------------------------------
  // Descriptor cache: DBG_CMD (cell, slot, array), then DBG_STATUS polled until the result is
  // held ([1] set, [0] clear) or `limit` cycles passed; then DBG_OWN, DBG_WIN, DBG_FEND and the
  // 16 words of DBG_DATA. cycles: from the DBG_CMD write's completion to the completion of the
  // status read that showed the result (AXI4-Lite access time included). ok is 0 on a
  // time-out.
  task desc_dbg_read(bit rq, int unsigned cell_i, int unsigned slot, int unsigned limit,
                     output bit [31:0] own, output bit [31:0] win, output bit [31:0] fend,
                     output byte unsigned blk[$], output int unsigned cycles, output bit ok);
    bit              [31:0] st;
    bit              [31:0] w;
    longint unsigned        t0;
    wr(`OMR_RB_DESC | 24'h010, {rq, 7'h0, 8'(slot), 16'(cell_i)});
    t0 = core.cycle;
    do begin
      rd(`OMR_RB_DESC | 24'h014, st);
      cycles = int'(core.cycle - t0);
    end while (!(st[1] && !st[0]) && cycles < limit);
    ok = st[1] && !st[0];
    rd(`OMR_RB_DESC | 24'h018, own);
    rd(`OMR_RB_DESC | 24'h01C, win);
    rd(`OMR_RB_DESC | 24'h020, fend);
    blk.delete();
    for (int i = 0; i < 16; i++) begin
      rd(`OMR_RB_DESC | 24'(12'h040 + 12'(4 * i)), w);
      for (int k = 0; k < 4; k++) blk.push_back(w[8*k+:8]);
    end
  endtask

  // Key unit: CMD 4 (key cache slot) or 5 (page cache slot) on slot ARG, then DBG_STATUS
  // polled until [0] (data valid) is set and [1] (read pending) clear, or `limit` cycles passed; then the seven DBG_DATA
  // words, least significant first. cycles as for desc_dbg_read.
  task ktu_dbg_read(bit page, int unsigned slot, int unsigned limit, output bit [223:0] d,
                    output int unsigned cycles, output bit ok);
    bit              [31:0] st;
    bit              [31:0] w;
    longint unsigned        t0;
    wr(`OMR_RB_KTU | 24'h004, 32'(slot & 24'hFF_FFFF));
    wr(`OMR_RB_KTU | 24'h000, page ? 32'd5 : 32'd4);
    t0 = core.cycle;
    do begin
      rd(`OMR_RB_KTU | 24'h00C, st);
      cycles = int'(core.cycle - t0);
    end while (!(st[0] && !st[1]) && cycles < limit);
    ok = st[0] && !st[1];
    for (int i = 0; i < 7; i++) begin
      rd(`OMR_RB_KTU | 24'(12'h010 + 12'(4 * i)), w);
      d[32*i+:32] = w;
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Debug window (Observability chapter, Debug window and Registers: DBG_TARGET, DBG_INDEX,
  // DBG_CMD, DBG_STATUS, DBG_INFO, DBG_DATA)
  // ---------------------------------------------------------------------------------------
  // One read of `target` at `index`: DBG_STATUS polled until busy ([0]) clears or `limit`
  // cycles passed, then DBG_INFO and the 32 words of DBG_DATA. busy_after: cycles from the
  // DBG_CMD write's completion to the issue of the last status read that still saw busy (0
  // when none did): the answer came later than that, so a value above a wait bound proves the
  // bound missed. ok is 0 on a time-out.
  task win_read(int unsigned target, int unsigned index, int unsigned limit,
                output bit [31:0] data[32], output bit [31:0] info, output bit [31:0] status,
                output int unsigned busy_after, output bit ok);
    bit              [31:0] st;
    longint unsigned        t0;
    longint unsigned        a;
    wr(`OMR_RB_OBS | 24'h500, 32'(target & 3'h7));
    wr(`OMR_RB_OBS | 24'h504, 32'(index & 24'hFF_FFFF));
    wr(`OMR_RB_OBS | 24'h508, 32'h1);
    t0         = core.cycle;
    busy_after = 0;
    do begin
      a = core.cycle;
      rd(`OMR_RB_OBS | 24'h50C, st);
      if (st[0]) busy_after = int'(a - t0);
    end while (st[0] && core.cycle - t0 < longint'(limit));
    ok     = !st[0];
    status = st;
    rd(`OMR_RB_OBS | 24'h510, info);
    for (int i = 0; i < 32; i++) rd(`OMR_RB_OBS | 24'(12'h580 + 12'(4 * i)), data[i]);
  endtask

  // ---------------------------------------------------------------------------------------
  // Diagnosis
  // ---------------------------------------------------------------------------------------
  // The firmware structure an address belongs to, for traffic summaries.
  function string classify(longint unsigned a);
    longint unsigned ctx_end = ctx_base + 64'(omr_tb_cfg_pkg::NUM_QP + omr_tb_cfg_pkg::NUM_RAW) *
        `OMR_CTX_BYTES;
    if (a >= ctx_base && a < ctx_end) return $sformatf("context line q%0d", (a - ctx_base) >> 7);
    if (a >= key_base && a < key_base + 64'(key_count) * `OMR_KEY_BYTES)
      return $sformatf("key entry %0d", (a - key_base) >> 5);
    foreach (qps[q]) begin
      if (a >= qps[q].sq_base && a < qps[q].sq_base + (64'(1) << qps[q].sq_log) * 64)
        return $sformatf("SQ ring q%0d", q);
      if (a >= qps[q].rq_base && a < qps[q].rq_base + (64'(1) << qps[q].rq_log) * 64)
        return $sformatf("RQ ring q%0d", q);
    end
    foreach (cqs[c]) begin
      if (a >= cqs[c].base && a < cqs[c].base + 64'(cqs[c].entries()) * `OMR_CQE_BYTES)
        return $sformatf("CQ ring c%0d", c);
    end
    foreach (mrs[k]) begin
      if (!mrs[k].paged && a >= mrs[k].pa - (mrs[k].va & 64'hFFF) && a < mrs[k].pa + mrs[k].len)
        return $sformatf("region key %0d", k);
      if (mrs[k].paged) begin
        if (a >= mrs[k].page_list && a < mrs[k].page_list + 8 * mrs[k].pages.size())
          return $sformatf("page list key %0d", k);
        foreach (mrs[k].pages[j])
        if (a >= mrs[k].pages[j] && a < mrs[k].pages[j] + 4096)
          return $sformatf("region key %0d", k);
      end
    end
    return "unknown address";
  endfunction
endclass
