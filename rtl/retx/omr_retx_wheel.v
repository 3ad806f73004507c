// omr_retx_wheel: retransmit timer wheel of TIMER_SLOTS slots, one slot advance per timer tick.
// Function: each slot holds a singly linked list of entries of QP_W bits (head RAM by slot,
//   next-pointer RAM by entry: an entry is in at most one list, which the caller keeps; the
//   caller's entry is {kind, queue}, so a queue may hold one entry of each kind).
//   An arm (queue, 16-bit deadline tick) is pushed at the head of the deadline's slot; a
//   deadline that is due or past goes to the next slot, one at or beyond TIMER_SLOTS ticks to
//   the slot before the current one (it fires early and the caller re-arms it). A tick detaches
//   the next slot's list and walks it, one expiry event per cycle. Entries are not removed on
//   disarm: the caller checks each expiry against the context (lazy cancel).
// Latency: an arm is written two cycles after it is taken; a tick's first expiry is offered
//   two cycles after its detach is issued; then one per cycle while m_exp_ready is high.
// Hazards: the head RAM's read-before-write is covered by forwarding the previous cycle's head
//   write; the next pointer of a queue is read when its expiry is taken, before the queue can
//   be armed again. Ticks that arrive while a list is walked are counted (up to 15) and the
//   wheel catches up at one slot per walk.
// Debug port: reads a slot's head (head RAM port: detach, then debug, then arm) or an entry's
//   next pointer (next RAM port, in a cycle with no expiry taken; the offered entry is then
//   kept in the walk register); answer two cycles after the request is taken.
// Handshakes: s_arm valid/ready (ready low in a detach or debug slot read cycle and during
//   the reset sweep); m_exp valid/ready; s_dbg valid/ready, m_dbg a pulse.
module omr_retx_wheel #(
    parameter integer QP_W        = 14,
    parameter integer TIMER_SLOTS = 1024
) (
    input  wire            clk,          // clock
    input  wire            rst,          // synchronous reset, active high
    input  wire            cfg_tick,     // timer tick (pulse)
    // arm requests
    input  wire            s_arm_valid,  // arm offered
    output wire            s_arm_ready,  // taken
    input  wire [QP_W-1:0] s_arm_qid,    // queue
    input  wire [    15:0] s_arm_dl,     // deadline tick
    // expiry events
    output wire            m_exp_valid,  // expiry offered
    input  wire            m_exp_ready,  // taken
    output wire [QP_W-1:0] m_exp_qid,    // queue
    // debug reads
    input  wire            s_dbg_valid,  // debug read offered
    output wire            s_dbg_ready,  // taken
    input  wire            s_dbg_entry,  // 1: an entry's next pointer, 0: a slot's head
    input  wire [    15:0] s_dbg_index,  // entry or slot (low bits)
    output wire            m_dbg_valid,  // answer (pulse)
    output wire [  QP_W:0] m_dbg_ptr,    // valid bit above an entry
    output wire [    15:0] m_dbg_now,    // tick count
    // status
    output wire [    15:0] now_tick,     // tick of the slot last detached
    output wire            init_done     // head RAM sweep finished
);

  localparam integer SLOT_W = $clog2(TIMER_SLOTS);
  localparam integer PTR_W = QP_W + 1;  // valid bit above the queue number
  localparam [15:0] SLOTS16 = TIMER_SLOTS[15:0];

  generate
    if (TIMER_SLOTS < 2 || TIMER_SLOTS > 32768 || (TIMER_SLOTS & (TIMER_SLOTS - 1)) != 0)
    begin : g_bad_slots
      $error("omr_retx_wheel: TIMER_SLOTS must be a power of two from 2 to 32768");
    end
    if (QP_W < 1 || QP_W > 15) begin : g_bad_qp_w
      $error("omr_retx_wheel: QP_W must be 1 to 15");
    end
  endgenerate

  // ------------------------------------------------------------------------------------------
  // Reset sweep of the head RAM
  // ------------------------------------------------------------------------------------------
  reg              init_reg;
  reg [SLOT_W-1:0] init_cnt_reg;

  always @(posedge clk) begin
    if (rst) begin
      init_reg     <= 1'b0;
      init_cnt_reg <= {SLOT_W{1'b0}};
    end else if (!init_reg) begin
      init_cnt_reg <= init_cnt_reg + 1'b1;
      if (init_cnt_reg == {SLOT_W{1'b1}}) begin
        init_reg <= 1'b1;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Tick count and the issue of detaches and arms (one head RAM read per cycle)
  // ------------------------------------------------------------------------------------------
  reg  [      15:0] now_reg;
  reg  [       3:0] pend_reg;
  reg               dbg_busy_reg;  // a debug read is between its RAM read and its answer
  // The index is cut to the slot or entry width (the debug window checks the range).
  /* verilator lint_off UNUSEDSIGNAL */
  wire              unused_dbg_index = ^s_dbg_index;
  /* verilator lint_on UNUSEDSIGNAL */
  reg               s1_v_reg;
  reg               s1_det_reg;
  reg  [SLOT_W-1:0] s1_slot_reg;
  reg  [  QP_W-1:0] s1_qp_reg;
  reg               walk_v_reg;
  reg  [  QP_W-1:0] walk_qp_reg;
  reg               walk_ram_reg;
  wire [ PTR_W-1:0] nx_rdata;
  wire              cur_v = walk_ram_reg ? nx_rdata[QP_W] : walk_v_reg;
  wire [  QP_W-1:0] cur_qp = walk_ram_reg ? nx_rdata[QP_W-1:0] : walk_qp_reg;
  wire              walk_busy = cur_v || (s1_v_reg && s1_det_reg);
  wire              det_go = init_reg && (pend_reg != 4'd0) && !walk_busy;
  // A debug slot read takes the head RAM port after a detach and before an arm.
  wire              dbg_hd_go = s_dbg_valid && !s_dbg_entry && init_reg && !det_go && !dbg_busy_reg;
  wire              arm_go = s_arm_valid && init_reg && !det_go && !dbg_hd_go;
  wire [      15:0] now_n = now_reg + 16'd1;
  wire [      15:0] arm_d = s_arm_dl - now_reg;
  reg  [SLOT_W-1:0] arm_slot;

  // Slot of an arm: never the slot of now_reg, whose list is already detached.
  always @* begin
    if (arm_d == 16'd0 || arm_d[15]) begin
      arm_slot = now_n[SLOT_W-1:0];
    end else if (arm_d >= SLOTS16) begin
      arm_slot = now_reg[SLOT_W-1:0] - 1'b1;
    end else begin
      arm_slot = s_arm_dl[SLOT_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      now_reg  <= 16'd0;
      pend_reg <= 4'd0;
    end else begin
      if (det_go) begin
        now_reg <= now_n;
      end
      if (cfg_tick && !det_go && pend_reg != 4'hF) begin
        pend_reg <= pend_reg + 4'd1;
      end else if (det_go && !cfg_tick) begin
        pend_reg <= pend_reg - 4'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      s1_v_reg <= 1'b0;
    end else begin
      s1_v_reg <= det_go || arm_go;
    end
  end

  always @(posedge clk) begin
    if (det_go || arm_go) begin
      s1_det_reg  <= det_go;
      s1_slot_reg <= det_go ? now_n[SLOT_W-1:0] : arm_slot;
      s1_qp_reg   <= s_arm_qid;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Head RAM with one-back forwarding
  // ------------------------------------------------------------------------------------------
  wire [ PTR_W-1:0] hd_rdata;
  reg               fw_v_reg;
  reg  [SLOT_W-1:0] fw_slot_reg;
  reg  [ PTR_W-1:0] fw_val_reg;
  wire [ PTR_W-1:0] hd_old = (fw_v_reg && fw_slot_reg == s1_slot_reg) ? fw_val_reg : hd_rdata;
  wire              hd_we = !init_reg || s1_v_reg;
  wire [SLOT_W-1:0] hd_waddr = init_reg ? s1_slot_reg : init_cnt_reg;
  wire [ PTR_W-1:0] hd_wdata = (init_reg && !s1_det_reg) ? {1'b1, s1_qp_reg} : {PTR_W{1'b0}};

  omr_ram_1r1w #(
      .WIDTH(PTR_W),
      .DEPTH(TIMER_SLOTS)
  ) u_head (
      .clk    (clk),
      .wr_en  (hd_we),
      .wr_mask(1'b1),
      .wr_addr(hd_waddr),
      .wr_data(hd_wdata),
      .rd_en  (det_go || arm_go || dbg_hd_go),
      .rd_addr(det_go ? now_n[SLOT_W-1:0] : dbg_hd_go ? s_dbg_index[SLOT_W-1:0] : arm_slot),
      .rd_data(hd_rdata)
  );

  always @(posedge clk) begin
    if (rst) begin
      fw_v_reg <= 1'b0;
    end else begin
      fw_v_reg <= init_reg && s1_v_reg;
    end
  end

  always @(posedge clk) begin
    if (s1_v_reg) begin
      fw_slot_reg <= s1_slot_reg;
      fw_val_reg  <= hd_wdata;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Next-pointer RAM and the list walk
  // ------------------------------------------------------------------------------------------
  // A debug entry read takes the next RAM port in a cycle with no expiry taken: when the
  // offered expiry waits (offered before and not taken), or when the next one is not yet
  // offered (its offer is held this one cycle). The entry on offer is kept in the walk
  // register, since the RAM output changes.
  // m_exp_valid does not depend on m_exp_ready: a read beside a waiting offer goes only when
  // that offer is not taken in the cycle.
  reg  exp_stuck_reg;  // m_exp offered in the last cycle and not taken
  wire dbg_nx_req = s_dbg_valid && s_dbg_entry && init_reg && !dbg_busy_reg;
  wire dbg_nx_hold = dbg_nx_req && !exp_stuck_reg;
  wire dbg_nx_go = dbg_nx_hold || (dbg_nx_req && exp_stuck_reg && !m_exp_ready);
  wire exp_offer = cur_v && !dbg_nx_hold;
  wire exp_take = exp_offer && m_exp_ready;

  omr_ram_1r1w #(
      .WIDTH(PTR_W),
      .DEPTH(1 << QP_W)
  ) u_next (
      .clk    (clk),
      .wr_en  (s1_v_reg && !s1_det_reg),
      .wr_mask(1'b1),
      .wr_addr(s1_qp_reg),
      .wr_data(hd_old),
      .rd_en  (exp_take || dbg_nx_go),
      .rd_addr(dbg_nx_go ? s_dbg_index[QP_W-1:0] : cur_qp),
      .rd_data(nx_rdata)
  );

  // The walk starts from the detached head (a register), then follows the next-pointer RAM
  // output, which holds until the next read.
  always @(posedge clk) begin
    if (rst) begin
      walk_v_reg   <= 1'b0;
      walk_ram_reg <= 1'b0;
    end else if (s1_v_reg && s1_det_reg) begin
      walk_v_reg   <= hd_old[QP_W];
      walk_ram_reg <= 1'b0;
    end else if (exp_take) begin
      walk_v_reg   <= 1'b0;
      walk_ram_reg <= 1'b1;
    end else if (dbg_nx_go) begin
      walk_v_reg   <= cur_v;
      walk_ram_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (s1_v_reg && s1_det_reg) begin
      walk_qp_reg <= hd_old[QP_W-1:0];
    end else if (dbg_nx_go) begin
      walk_qp_reg <= cur_qp;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      exp_stuck_reg <= 1'b0;
    end else begin
      exp_stuck_reg <= exp_offer && !m_exp_ready;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Debug read answers: the RAM output the cycle after the read, with the head RAM's one-back
  // forwarding for a slot read (the write of the read's cycle is in fw_* then).
  // ------------------------------------------------------------------------------------------
  reg               dbg_s1_reg;
  reg               dbg_ent_reg;
  reg  [SLOT_W-1:0] dbg_slot_reg;
  reg               dbg_ans_reg;
  reg  [ PTR_W-1:0] dbg_ptr_reg;
  wire              dbg_go = dbg_hd_go || dbg_nx_go;
  wire [ PTR_W-1:0] dbg_hd_val = (fw_v_reg && fw_slot_reg == dbg_slot_reg) ? fw_val_reg : hd_rdata;

  always @(posedge clk) begin
    if (rst) begin
      dbg_busy_reg <= 1'b0;
      dbg_s1_reg   <= 1'b0;
      dbg_ans_reg  <= 1'b0;
    end else begin
      dbg_s1_reg  <= dbg_go;
      dbg_ans_reg <= dbg_s1_reg;
      if (dbg_go) begin
        dbg_busy_reg <= 1'b1;
      end else if (dbg_ans_reg) begin
        dbg_busy_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (dbg_go) begin
      dbg_ent_reg  <= dbg_nx_go;
      dbg_slot_reg <= s_dbg_index[SLOT_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (dbg_s1_reg) begin
      dbg_ptr_reg <= dbg_ent_reg ? nx_rdata : dbg_hd_val;
    end
  end

  assign s_arm_ready = init_reg && !det_go && !dbg_hd_go;
  assign m_exp_valid = exp_offer;
  assign s_dbg_ready = dbg_go;
  assign m_dbg_valid = dbg_ans_reg;
  assign m_dbg_ptr   = dbg_ptr_reg;
  assign m_dbg_now   = now_reg;
  assign m_exp_qid   = cur_qp;
  assign now_tick    = now_reg;
  assign init_done   = init_reg;

endmodule
