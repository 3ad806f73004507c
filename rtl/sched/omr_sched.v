// omr_sched: doorbell scheduler.
// Function: a 64-deep doorbell FIFO; per-queue tables (active bit, state, class, enable,
//   producer index, burst) in single-port RAMs, operated on by doorbells, segmenter reports,
//   kicks, table commands and invalidations (omr_sched_tab); four class queues with deficit
//   round-robin across classes and FIFO order inside each (omr_sched_drr); at most
//   OMR_SCHED_AHEAD dispatches outstanding; freeze and single step; rate-limiter wake-up (a
//   queue whose service stopped on an empty token bucket is parked and woken through the timer
//   wheel's wake-up lists: a 4-entry arm FIFO to the wheel, wake-ups through a skid buffer);
//   the scheduler block's registers (Doorbell scheduler chapter of the specification).
// Latency: a doorbell of an idle queue is at the dispatch output about 7 cycles after it leaves
//   the doorbell FIFO when its class has the turn (table read and write, class queue,
//   producer-index read).
// Handshakes: valid/ready on s_sqdb, s_rpt, s_kick, s_ekick, s_inv, m_warm, s_wake and m_dsp;
//   s_inv is taken once the doorbell FIFO is empty (every earlier doorbell applied); the register
//   bus answers in the cycle after an access, a queue table command when it has completed
//   (within 16 cycles after the reset sweep).
`include "omr_defs.vh"
module omr_sched #(
    parameter QID_W   = 15,
    parameter NUM_QP  = 16384,
    parameter NUM_RAW = 64
) (
    input  wire                       clk,            // clock
    input  wire                       rst,            // synchronous reset
    // global enable (register CTRL[0]): doorbells are recorded while it is clear, and
    // dispatch starts once it is set
    input  wire                       cfg_enable,     // global enable
    // SQ doorbells from the register block
    input  wire                       s_sqdb_valid,   // doorbell valid
    output wire                       s_sqdb_ready,   // FIFO has room
    input  wire [          QID_W-1:0] s_sqdb_qid,     // queue
    input  wire [     `OMR_IDX_W-1:0] s_sqdb_pi,      // new producer index
    // dispatches to the segmenter
    output wire                       m_dsp_valid,    // dispatch valid
    input  wire                       m_dsp_ready,    // taken
    output wire [          QID_W-1:0] m_dsp_qid,      // queue
    output wire [     `OMR_IDX_W-1:0] m_dsp_pi,       // producer index
    output wire [                7:0] m_dsp_burst,    // burst packets
    output wire [                1:0] m_dsp_cls,      // service class
    // reports from the segmenter
    input  wire                       s_rpt_valid,    // report valid
    output wire                       s_rpt_ready,    // taken
    input  wire [          QID_W-1:0] s_rpt_qid,      // queue
    input  wire [     `OMR_IDX_W-1:0] s_rpt_ci,       // new consumer index
    input  wire [    `OMR_MLEN_W-1:0] s_rpt_bytes,    // frame bytes sent
    input  wire [                7:0] s_rpt_pkts,     // packets sent
    input  wire [     `OMR_RPT_W-1:0] s_rpt_reason,   // OMR_RPT_*
    input  wire [               15:0] s_rpt_wake,     // wake tick (reason no tokens)
    // rate-limiter wake-ups through the timer wheel (requester retransmission)
    output wire                       m_warm_valid,   // wake-up arm offered
    input  wire                       m_warm_ready,   // taken
    output wire [          QID_W-1:0] m_warm_qid,     // queue
    output wire [               15:0] m_warm_dl,      // wake tick
    input  wire                       s_wake_valid,   // wake-up offered
    output wire                       s_wake_ready,   // taken
    input  wire [          QID_W-1:0] s_wake_qid,     // queue
    input  wire [               15:0] wheel_now,      // the wheel's tick count
    // kicks
    input  wire                       s_kick_valid,   // kick from retransmission
    output wire                       s_kick_ready,   // taken
    input  wire [          QID_W-1:0] s_kick_qid,     // queue
    input  wire                       s_kick_rwd,     // 1: rewind (serve), 0: progress
    input  wire                       s_ekick_valid,  // kick from the error controller
    output wire                       s_ekick_ready,  // taken
    input  wire [          QID_W-1:0] s_ekick_qid,    // queue
    // queue invalidation from the register block (QP_CMD INVAL: the queue is created again)
    input  wire                       s_inv_valid,    // invalidation valid
    output wire                       s_inv_ready,    // taken: the queue's entry is reset
    input  wire [          QID_W-1:0] s_inv_qid,      // queue
    // register bus of the scheduler block
    input  wire                       s_reg_valid,    // access (pulse)
    input  wire                       s_reg_we,       // write
    input  wire [`OMR_RB_BLOCK_W-1:0] s_reg_addr,     // byte offset in the block
    input  wire [               31:0] s_reg_wdata,    // write data
    input  wire [                3:0] s_reg_wstrb,    // write byte strobes
    output reg                        m_reg_ack,      // answer (pulse)
    output reg  [               31:0] m_reg_rdata,    // read data
    output reg                        m_reg_err,      // undefined address
    // status and events
    output wire                       init_done,      // reset sweeps done
    output wire [      `OMR_EV_W-1:0] ev_pulse        // event pulses
);

  localparam NQ = NUM_QP + NUM_RAW;
  localparam DB_DEPTH = 64;
  localparam DB_W = QID_W + `OMR_IDX_W;
  localparam DB_CW = $clog2(DB_DEPTH + 1);
  localparam Q_W = 24;
  localparam DEF_W = 28;
  localparam [Q_W-1:0] Q_RESET = 24'd8192;
  // Registers (byte offsets in the block).
  localparam [11:0] R_CTRL = 12'h000;
  localparam [11:0] R_STATUS = 12'h004;
  localparam [11:0] R_QUANTUM = 12'h010;
  localparam [11:0] R_DEFICIT = 12'h020;
  localparam [11:0] R_QT_QID = 12'h040;
  localparam [11:0] R_QT_DATA = 12'h044;
  localparam [11:0] R_QT_CMD = 12'h048;
  localparam [11:0] R_QT_RESULT = 12'h04C;
  localparam [11:0] R_LAST_DSP = 12'h050;
  localparam [11:0] R_DSP_COUNT = 12'h054;
  localparam [11:0] R_NOTOK_COUNT = 12'h058;
  localparam [11:0] R_WAKE_COUNT = 12'h05C;
  localparam [11:0] R_TPARK_COUNT = 12'h060;
  localparam ARM_DEPTH = 4;
  localparam ARM_CW = $clog2(ARM_DEPTH + 1);
  localparam CTRL_FREEZE = 0;
  localparam CTRL_STEP = 1;
  localparam QT_EN_BIT = 16;
  // Event bits (Doorbell scheduler chapter, Events).
  localparam EV_DB = 0;
  localparam EV_COAL = 1;
  localparam EV_DSP = 2;
  localparam EV_RPT = 6;
  localparam EV_KICK = 11;
  localparam EV_EKICK = 12;
  localparam EV_PARK = 13;
  localparam EV_NOTOK = 14;
  localparam EV_WAKE = 15;

  generate
    if (QID_W != $clog2(NUM_QP + NUM_RAW)) begin : g_bad_qid_w
      $error("omr_sched: QID_W must be $clog2(NUM_QP + NUM_RAW)");
    end
    if (NUM_QP < 1 || NUM_RAW < 1) begin : g_bad_num
      $error("omr_sched: NUM_QP and NUM_RAW must be at least 1");
    end
  endgenerate

  // ------------------------------------------------------------------------------------------
  // Doorbell FIFO.
  // ------------------------------------------------------------------------------------------
  wire             db_valid;
  wire             db_ready;
  wire [ DB_W-1:0] db_data;
  wire [DB_CW-1:0] db_count;

  omr_ram_fifo #(
      .WIDTH(DB_W),
      .DEPTH(DB_DEPTH)
  ) u_db_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_sqdb_valid),
      .s_ready(s_sqdb_ready),
      .s_data ({s_sqdb_qid, s_sqdb_pi}),
      .m_valid(db_valid),
      .m_ready(db_ready),
      .m_data (db_data),
      .count  (db_count)
  );

  // ------------------------------------------------------------------------------------------
  // Registers.
  // ------------------------------------------------------------------------------------------
  reg                freeze_reg;
  reg  [  Q_W*4-1:0] quantum_reg;
  reg  [  QID_W-1:0] qt_qid_reg;
  reg  [       31:0] qt_data_reg;
  reg                qt_pend_reg;
  reg                qt_we_reg;
  wire               wr_acc;
  wire [       31:0] wr_word;
  wire               step;
  wire               qt_cmd;
  wire               qt_ready;
  wire               qt_done;
  wire [       31:0] qt_result;
  wire               tab_init;
  wire               drr_init;
  wire               step_pend;
  wire [DEF_W*4-1:0] deficit;
  wire [        7:0] ahead;
  wire [  QID_W+1:0] last_dsp;
  wire [       31:0] dsp_count;
  reg  [       31:0] notok_cnt_reg;
  reg  [       31:0] wake_cnt_reg;
  reg  [       31:0] tpark_cnt_reg;

  assign wr_acc    = s_reg_valid && s_reg_we;
  // STEP reads as zero, so a write without byte 0 does not step; QT_CMD acts only when its
  // command byte is strobed.
  assign step      = wr_acc && (s_reg_addr == R_CTRL) && wr_word[CTRL_STEP];
  assign qt_cmd    = wr_acc && (s_reg_addr == R_QT_CMD) && s_reg_wstrb[0] && init_done;
  assign init_done = tab_init && drr_init;

  always @(posedge clk) begin
    if (rst) begin
      freeze_reg  <= 1'b0;
      quantum_reg <= {4{Q_RESET}};
      qt_qid_reg  <= {QID_W{1'b0}};
      qt_data_reg <= 32'd0;
    end else if (wr_acc) begin
      if (s_reg_addr == R_CTRL) begin
        freeze_reg <= wr_word[CTRL_FREEZE];
      end
      if (s_reg_addr[11:4] == R_QUANTUM[11:4]) begin
        quantum_reg[Q_W*s_reg_addr[3:2]+:Q_W] <= wr_word[Q_W-1:0];
      end
      if (s_reg_addr == R_QT_QID) begin
        qt_qid_reg <= wr_word[QID_W-1:0];
      end
      if (s_reg_addr == R_QT_DATA) begin
        qt_data_reg <= wr_word;
      end
    end
  end

  // A queue table command holds the register bus until the table has executed it.
  always @(posedge clk) begin
    if (rst) begin
      qt_pend_reg <= 1'b0;
    end else if (qt_cmd) begin
      qt_pend_reg <= 1'b1;
    end else if (qt_ready) begin
      qt_pend_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (qt_cmd) begin
      qt_we_reg <= s_reg_wdata[0];
    end
  end

  reg [31:0] rd_word;
  reg        rd_ok;

  always @* begin
    rd_ok   = 1'b1;
    rd_word = 32'd0;
    case (s_reg_addr)
      R_CTRL: rd_word = {31'd0, freeze_reg};
      R_STATUS:
      rd_word = {
        9'd0, {(7 - DB_CW) {1'b0}}, db_count, ahead, 5'd0, step_pend, freeze_reg, init_done
      };
      R_QT_QID: rd_word = {{(32 - QID_W) {1'b0}}, qt_qid_reg};
      R_QT_DATA: rd_word = qt_data_reg;
      R_QT_CMD: rd_word = 32'd0;
      R_QT_RESULT: rd_word = qt_result;
      R_LAST_DSP: rd_word = {(dsp_count != 32'd0), {(31 - QID_W - 2) {1'b0}}, last_dsp};
      R_DSP_COUNT: rd_word = dsp_count;
      R_NOTOK_COUNT: rd_word = notok_cnt_reg;
      R_WAKE_COUNT: rd_word = wake_cnt_reg;
      R_TPARK_COUNT: rd_word = tpark_cnt_reg;
      default: begin
        if (s_reg_addr[11:4] == R_QUANTUM[11:4]) begin
          rd_word = {8'd0, quantum_reg[Q_W*s_reg_addr[3:2]+:Q_W]};
        end else if (s_reg_addr[11:4] == R_DEFICIT[11:4]) begin
          rd_word = {
            {(32 - DEF_W) {deficit[DEF_W*s_reg_addr[3:2]+DEF_W-1]}},
            deficit[DEF_W*s_reg_addr[3:2]+:DEF_W]
          };
        end else begin
          rd_ok = 1'b0;
        end
      end
    endcase
  end

  // A write merges its strobed bytes into the addressed register's value as it reads back.
  assign wr_word = `OMR_WMERGE(rd_word, s_reg_wdata, s_reg_wstrb);

  // Answers: the next cycle, or when a queue table command completes. A command written
  // before the reset sweep finished is refused with an error at once.
  always @(posedge clk) begin
    if (rst) begin
      m_reg_ack <= 1'b0;
    end else begin
      m_reg_ack <= (s_reg_valid && !qt_cmd) || qt_done;
    end
  end

  always @(posedge clk) begin
    if (s_reg_valid && !qt_cmd) begin
      m_reg_rdata <= s_reg_we ? 32'd0 : rd_word;
      m_reg_err   <= !rd_ok || (s_reg_we && s_reg_addr == R_QT_CMD && s_reg_wstrb[0] && !init_done);
    end else if (qt_done) begin
      m_reg_rdata <= 32'd0;
      m_reg_err   <= 1'b0;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Tables and dispatch.
  // ------------------------------------------------------------------------------------------
  wire                   phase;
  wire                   dr_en;
  wire [      QID_W-1:0] dr_qid;
  wire [ `OMR_IDX_W-1:0] dr_pi;
  wire [            7:0] dr_burst;
  wire                   enq_valid;
  wire [            1:0] enq_cls;
  wire [      QID_W-1:0] enq_qid;
  wire                   chg_valid;
  wire [            1:0] chg_cls;
  wire [`OMR_MLEN_W-1:0] chg_bytes;
  wire                   rpt_done;
  wire [            3:0] byp_ok;
  wire                   byp_valid;
  wire [            1:0] byp_cls;
  wire [      QID_W-1:0] byp_qid;
  wire                   ev_db;
  wire                   ev_coal;
  wire [            4:0] ev_rpt;
  wire                   ev_kick;
  wire                   ev_ekick;
  wire                   ev_park;
  wire                   ev_notok;
  wire                   ev_wake;
  wire                   ev_tpark;
  wire [            3:0] ev_dsp;
  wire                   wk_valid;
  wire                   wk_ready;
  wire [      QID_W-1:0] wk_qid;
  wire                   arm_valid;
  wire [      QID_W-1:0] arm_qid;
  wire [           15:0] arm_dl;
  wire                   arm_room;
  wire                   arm_ready;
  wire [     ARM_CW-1:0] arm_count;
  wire                   inv_ok;

  // An invalidation is taken only when every doorbell before it has reached the table (no
  // doorbell can enter meanwhile: the register block serves one access at a time). The table
  // drains the FIFO on its own, so the wait is bounded (64 doorbells, one operation each).
  assign inv_ok = (db_count == {DB_CW{1'b0}});

  // Wake-ups from the wheel: a register stage between the wheel's list walk and the table's
  // arbiter. The wheel walks one entry per wake-up taken, so nothing is lost while it waits.
  omr_skid_buf #(
      .WIDTH(QID_W)
  ) u_wake_buf (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_wake_valid),
      .s_ready(s_wake_ready),
      .s_data (s_wake_qid),
      .m_valid(wk_valid),
      .m_ready(wk_ready),
      .m_data (wk_qid)
  );

  // Wake-up arms to the wheel. An operation that may arm (a no-tokens report, a wake-up) is
  // taken only while the FIFO has room for one arm more than it holds and the arm being
  // pushed, so no arm is ever dropped (a lost arm would leave its queue parked for ever).
  assign arm_room = ({1'b0, arm_count} + {{ARM_CW{1'b0}}, arm_valid}) < ARM_DEPTH[ARM_CW:0];

  omr_sync_fifo #(
      .WIDTH(QID_W + 16),
      .DEPTH(ARM_DEPTH)
  ) u_arm_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(arm_valid),
      .s_ready(arm_ready),
      .s_data ({arm_qid, arm_dl}),
      .m_valid(m_warm_valid),
      .m_ready(m_warm_ready),
      .m_data ({m_warm_qid, m_warm_dl}),
      .count  (arm_count)
  );

  // arm_ready is high whenever arm_valid is (room checked when the operation was taken):
  // omr_sched_chk asserts it.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_arm_ready;
  assign unused_arm_ready = arm_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  omr_sched_tab #(
      .QID_W(QID_W),
      .NQ   (NQ)
  ) u_tab (
      .clk        (clk),
      .rst        (rst),
      .phase      (phase),
      .init_done  (tab_init),
      .db_valid   (db_valid),
      .db_ready   (db_ready),
      .db_qid     (db_data[`OMR_IDX_W+:QID_W]),
      .db_pi      (db_data[`OMR_IDX_W-1:0]),
      .rpt_valid  (s_rpt_valid),
      .rpt_ready  (s_rpt_ready),
      .rpt_qid    (s_rpt_qid),
      .rpt_ci     (s_rpt_ci),
      .rpt_bytes  (s_rpt_bytes),
      .rpt_reason (s_rpt_reason),
      .rpt_pkts   (s_rpt_pkts),
      .rpt_wake   (s_rpt_wake),
      .wake_valid (wk_valid),
      .wake_ready (wk_ready),
      .wake_qid   (wk_qid),
      .wheel_now  (wheel_now),
      .arm_room   (arm_room),
      .arm_valid  (arm_valid),
      .arm_qid    (arm_qid),
      .arm_dl     (arm_dl),
      .kick_valid (s_kick_valid),
      .kick_ready (s_kick_ready),
      .kick_qid   (s_kick_qid),
      .kick_rwd   (s_kick_rwd),
      .ekick_valid(s_ekick_valid),
      .ekick_ready(s_ekick_ready),
      .ekick_qid  (s_ekick_qid),
      .qt_valid   (qt_pend_reg),
      .qt_ready   (qt_ready),
      .qt_we      (qt_we_reg),
      .qt_qid     (qt_qid_reg),
      .qt_en      (qt_data_reg[QT_EN_BIT]),
      .qt_cls     (qt_data_reg[9:8]),
      .qt_burst   (qt_data_reg[7:0]),
      .qt_done    (qt_done),
      .qt_result  (qt_result),
      .inv_valid  (s_inv_valid),
      .inv_ok     (inv_ok),
      .inv_ready  (s_inv_ready),
      .inv_qid    (s_inv_qid),
      .dr_en      (dr_en),
      .dr_qid     (dr_qid),
      .dr_pi      (dr_pi),
      .dr_burst   (dr_burst),
      .byp_ok     (byp_ok),
      .byp_valid  (byp_valid),
      .byp_cls    (byp_cls),
      .byp_qid    (byp_qid),
      .enq_valid  (enq_valid),
      .enq_cls    (enq_cls),
      .enq_qid    (enq_qid),
      .chg_valid  (chg_valid),
      .chg_cls    (chg_cls),
      .chg_bytes  (chg_bytes),
      .rpt_done   (rpt_done),
      .ev_db      (ev_db),
      .ev_coal    (ev_coal),
      .ev_rpt     (ev_rpt),
      .ev_kick    (ev_kick),
      .ev_ekick   (ev_ekick),
      .ev_park    (ev_park),
      .ev_notok   (ev_notok),
      .ev_wake    (ev_wake),
      .ev_tpark   (ev_tpark)
  );

  // Rate-limiter counters (registers NOTOK_COUNT, WAKE_COUNT, TPARK_COUNT).
  always @(posedge clk) begin
    if (rst) begin
      notok_cnt_reg <= 32'd0;
      wake_cnt_reg  <= 32'd0;
      tpark_cnt_reg <= 32'd0;
    end else begin
      if (ev_notok) begin
        notok_cnt_reg <= notok_cnt_reg + 32'd1;
      end
      if (ev_wake) begin
        wake_cnt_reg <= wake_cnt_reg + 32'd1;
      end
      if (ev_tpark) begin
        tpark_cnt_reg <= tpark_cnt_reg + 32'd1;
      end
    end
  end

  omr_sched_drr #(
      .QID_W(QID_W),
      .NQ   (NQ)
  ) u_drr (
      .clk        (clk),
      .rst        (rst),
      .phase      (phase),
      .tab_ready  (tab_init),
      .init_done  (drr_init),
      .enq_valid  (enq_valid),
      .enq_cls    (enq_cls),
      .enq_qid    (enq_qid),
      .chg_valid  (chg_valid),
      .chg_cls    (chg_cls),
      .chg_bytes  (chg_bytes),
      .rpt_done   (rpt_done),
      .byp_ok     (byp_ok),
      .byp_valid  (byp_valid),
      .byp_cls    (byp_cls),
      .byp_qid    (byp_qid),
      .dr_en      (dr_en),
      .dr_qid     (dr_qid),
      .dr_pi      (dr_pi),
      .dr_burst   (dr_burst),
      .enable     (cfg_enable),
      .freeze     (freeze_reg),
      .step       (step),
      .step_pend  (step_pend),
      .quantum    (quantum_reg),
      .m_dsp_valid(m_dsp_valid),
      .m_dsp_ready(m_dsp_ready),
      .m_dsp_qid  (m_dsp_qid),
      .m_dsp_pi   (m_dsp_pi),
      .m_dsp_burst(m_dsp_burst),
      .m_dsp_cls  (m_dsp_cls),
      .deficit    (deficit),
      .ahead      (ahead),
      .last_dsp   (last_dsp),
      .dsp_count  (dsp_count),
      .ev_dsp     (ev_dsp)
  );

  // ------------------------------------------------------------------------------------------
  // Events.
  // ------------------------------------------------------------------------------------------
  assign ev_pulse[EV_DB]     = ev_db;
  assign ev_pulse[EV_COAL]   = ev_coal;
  assign ev_pulse[EV_DSP+:4] = ev_dsp;
  assign ev_pulse[EV_RPT+:5] = ev_rpt;
  assign ev_pulse[EV_KICK]   = ev_kick;
  assign ev_pulse[EV_EKICK]  = ev_ekick;
  assign ev_pulse[EV_PARK]   = ev_park;
  assign ev_pulse[EV_NOTOK]  = ev_notok;
  assign ev_pulse[EV_WAKE]   = ev_wake;

endmodule
