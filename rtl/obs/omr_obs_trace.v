// omr_obs_trace: trace buffer of DEPTH rows of 128 bits in a single-port RAM.
// Function: NSRC record sources, each a valid pulse with an 88-bit body (QPN, opcode, PSN,
//   information word), pass a source-enable mask and a QPN value/mask filter (and, for the
//   sources marked in OPC_SRC, an opcode value/mask filter); a passing record takes its
//   source's one-entry hold register, stamped with the cycle count of its tap. An oldest-first
//   arbiter moves one held record per cycle into a four-entry FIFO, and the FIFO head is
//   written to the RAM ring whenever the port is not taken by a readout. A trigger (the
//   selected event-bus bit, or a register write) starts the post-trigger count; after POST
//   more rows the recording stops. A record that finds its hold register full is lost and
//   counted.
// Latency: a source pulse is tapped at the next edge, held one cycle later, in the FIFO the
//   cycle after that when granted, and written to the RAM from the FIFO head (about four
//   cycles when idle). A readout takes the RAM port in the cycle after its register write and
//   its row is in RD_DATA two cycles after that.
// Handshakes: sources have no ready. The register bus has no wait: reads of reg_rdata and
//   reg_err are combinational from registers; the caller registers them.
// Reset: rst stops the recording and clears status, pointers and counters; the RAM content is
//   undefined after reset and is never read as a valid row before it was written.
`include "omr_defs.vh"

module omr_obs_trace #(
    parameter integer DEPTH   = 4096,
    parameter integer NSRC    = 8,
    parameter [  7:0] OPC_SRC = 8'h1F
) (
    input  wire                    clk,
    input  wire                    rst,
    // Record sources: source i at bits [88*i +: 88] = {QPN[24], opcode[8], PSN[24], info[32]}
    input  wire [        NSRC-1:0] src_valid,
    input  wire [     88*NSRC-1:0] src_body,
    // Event bus (registered by the caller), for the trigger
    input  wire [`OMR_EVBUS_W-1:0] ev_bus,
    // Register bus: the trace page of the observability block (offset within the page)
    input  wire                    s_reg_valid,
    input  wire                    s_reg_we,
    input  wire [             7:0] s_reg_addr,
    input  wire [            31:0] s_reg_wdata,
    input  wire [             3:0] s_reg_wstrb,
    output wire [            31:0] reg_rdata,
    output wire                    reg_err,
    // Events
    output wire                    ev_trigger,
    output wire                    ev_lost
);

  localparam integer ROW_W = $clog2(DEPTH);
  localparam integer CNT_W = ROW_W + 1;
  localparam integer BODY_W = 88;
  localparam integer REC_W = 128;
  localparam integer SRC_W = 3;
  localparam integer TS_W = 32;
  localparam integer FIFO_DEPTH = 4;
  localparam [31:0] DEPTH_W32 = DEPTH;
  localparam [CNT_W-1:0] DEPTH_CNT = DEPTH_W32[CNT_W-1:0];
  // Body fields used by the filters (the PSN at 32 and the information word at 0 are not)
  localparam integer B_OPC = 56;
  localparam integer B_QPN = 64;
  // Register offsets in the trace page
  localparam [7:0] R_CTRL = 8'h00;
  localparam [7:0] R_SRC = 8'h04;
  localparam [7:0] R_QPN = 8'h08;
  localparam [7:0] R_QMASK = 8'h0C;
  localparam [7:0] R_OPC = 8'h10;
  localparam [7:0] R_TRIG = 8'h14;
  localparam [7:0] R_PRE = 8'h18;
  localparam [7:0] R_POST = 8'h1C;
  localparam [7:0] R_STATUS = 8'h20;
  localparam [7:0] R_START = 8'h24;
  localparam [7:0] R_COUNT = 8'h28;
  localparam [7:0] R_TRG_ROW = 8'h2C;
  localparam [7:0] R_TRG_TIME = 8'h30;
  localparam [7:0] R_LOST = 8'h34;
  localparam [7:0] R_RD_ROW = 8'h38;
  localparam [7:0] R_DEPTH = 8'h3C;
  localparam [3:0] R_RD_DATA_PAGE = 4'h4;  // 0x40..0x4C: the row read, word 0 first
  // CTRL bits
  localparam integer C_RUN = 0;
  localparam integer C_FORCE = 1;

  generate
    if (DEPTH < 16 || (1 << ROW_W) != DEPTH || DEPTH > 32768) begin : g_bad_depth
      $error("omr_obs_trace: DEPTH must be a power of two from 16 to 32768");
    end
    if (NSRC < 2 || NSRC > 8) begin : g_bad_nsrc
      $error("omr_obs_trace: NSRC must be 2 to 8 (three source bits in a record)");
    end
  endgenerate

  wire             reg_wr = s_reg_valid && s_reg_we;
  // A write merges its strobed bytes into the addressed register's value as it reads back.
  // CTRL and RD_ROW start actions: they act only when byte 0 is strobed (CTRL's RUN and FORCE
  // are both in it).
  wire [     31:0] wr_word;

  // -------------------------------------------------------------------------------------------
  // Configuration registers
  // -------------------------------------------------------------------------------------------
  reg  [ NSRC-1:0] src_en_reg;
  reg  [     23:0] qpn_val_reg;
  reg  [     23:0] qpn_mask_reg;
  reg  [      7:0] opc_val_reg;
  reg  [      7:0] opc_mask_reg;
  reg  [      7:0] trg_sel_reg;
  reg              trg_ev_en_reg;
  reg  [ROW_W-1:0] pre_reg;
  reg  [ROW_W-1:0] post_reg;
  reg  [ROW_W-1:0] rd_row_reg;

  always @(posedge clk) begin
    if (rst) begin
      src_en_reg    <= {NSRC{1'b0}};
      qpn_val_reg   <= 24'd0;
      qpn_mask_reg  <= 24'd0;
      opc_val_reg   <= 8'd0;
      opc_mask_reg  <= 8'd0;
      trg_sel_reg   <= 8'd0;
      trg_ev_en_reg <= 1'b0;
      pre_reg       <= {ROW_W{1'b0}};
      post_reg      <= {ROW_W{1'b0}};
      rd_row_reg    <= {ROW_W{1'b0}};
    end else if (reg_wr) begin
      case (s_reg_addr)
        R_SRC: src_en_reg <= wr_word[NSRC-1:0];
        R_QPN: qpn_val_reg <= wr_word[23:0];
        R_QMASK: qpn_mask_reg <= wr_word[23:0];
        R_OPC: begin
          opc_val_reg  <= wr_word[7:0];
          opc_mask_reg <= wr_word[15:8];
        end
        R_TRIG: begin
          trg_sel_reg   <= wr_word[7:0];
          trg_ev_en_reg <= wr_word[8];
        end
        R_PRE: pre_reg <= wr_word[ROW_W-1:0];
        R_POST: post_reg <= wr_word[ROW_W-1:0];
        R_RD_ROW: rd_row_reg <= wr_word[ROW_W-1:0];
        default: ;
      endcase
    end
  end

  // -------------------------------------------------------------------------------------------
  // Recording state. A write of CTRL.RUN = 1 arms a new recording once the pipeline holds no
  // record of the previous one (taps, hold registers and FIFO drain within a few cycles while
  // nothing records); RUN = 0 stops the recording.
  // -------------------------------------------------------------------------------------------
  reg recording_reg;
  reg arm_pend_reg;
  reg triggered_reg;
  reg done_reg;
  reg [ROW_W-1:0] wr_row_reg;
  reg [CNT_W-1:0] written_reg;  // rows written since arming, saturating at DEPTH
  reg [CNT_W-1:0] post_left_reg;  // post-trigger rows still to write
  reg [CNT_W-1:0] post_done_reg;  // post-trigger rows written
  reg [ROW_W-1:0] trg_row_reg;
  reg [CNT_W-1:0] trg_before_reg;
  reg [TS_W-1:0] trg_time_reg;
  reg [TS_W-1:0] ts_reg;
  reg [31:0] lost_reg;
  reg trg_hit_reg;

  wire pipe_empty;
  wire ram_wr;  // a FIFO record is written to the RAM this cycle
  wire ctrl_wr = reg_wr && (s_reg_addr == R_CTRL) && s_reg_wstrb[0];
  // A write with FORCE set triggers and leaves RUN as it is; any other write sets RUN.
  wire force_wr = ctrl_wr && s_reg_wdata[C_FORCE];
  wire run_wr1 = ctrl_wr && !s_reg_wdata[C_FORCE] && s_reg_wdata[C_RUN];
  wire run_wr0 = ctrl_wr && !s_reg_wdata[C_FORCE] && !s_reg_wdata[C_RUN];
  wire arm_now = arm_pend_reg && pipe_empty && !run_wr0;
  wire trg_fire = recording_reg && !triggered_reg && ((trg_ev_en_reg && trg_hit_reg) || force_wr);
  wire post_last = triggered_reg && ram_wr && (post_left_reg == {{(CNT_W - 1) {1'b0}}, 1'b1});
  wire [CNT_W-1:0] written_inc = (written_reg[ROW_W]) ? written_reg : written_reg + 1'b1;
  wire [CNT_W-1:0] written_now = ram_wr ? written_inc : written_reg;
  wire [ROW_W-1:0] wr_row_now = ram_wr ? wr_row_reg + 1'b1 : wr_row_reg;

  always @(posedge clk) begin
    if (rst) ts_reg <= {TS_W{1'b0}};
    else ts_reg <= ts_reg + 1'b1;
  end

  always @(posedge clk) begin
    if (rst) trg_hit_reg <= 1'b0;
    else trg_hit_reg <= ev_bus[trg_sel_reg];
  end

  // Arming and stopping
  always @(posedge clk) begin
    if (rst) begin
      arm_pend_reg  <= 1'b0;
      recording_reg <= 1'b0;
    end else begin
      if (run_wr0) arm_pend_reg <= 1'b0;
      else if (run_wr1) arm_pend_reg <= 1'b1;
      else if (arm_now) arm_pend_reg <= 1'b0;
      if (run_wr0 || run_wr1 || post_last || (trg_fire && post_reg == {ROW_W{1'b0}})) begin
        recording_reg <= 1'b0;
      end else if (arm_now) begin
        recording_reg <= 1'b1;
      end
    end
  end

  // Trigger and post-trigger count
  always @(posedge clk) begin
    if (rst) begin
      triggered_reg <= 1'b0;
      done_reg      <= 1'b0;
      post_left_reg <= {CNT_W{1'b0}};
      post_done_reg <= {CNT_W{1'b0}};
    end else if (arm_now) begin
      triggered_reg <= 1'b0;
      done_reg      <= 1'b0;
      post_left_reg <= {CNT_W{1'b0}};
      post_done_reg <= {CNT_W{1'b0}};
    end else if (trg_fire) begin
      triggered_reg <= 1'b1;
      done_reg      <= (post_reg == {ROW_W{1'b0}});
      post_left_reg <= {1'b0, post_reg};
    end else if (triggered_reg && ram_wr && !done_reg) begin
      post_left_reg <= post_left_reg - 1'b1;
      post_done_reg <= post_done_reg + 1'b1;
      if (post_last) done_reg <= 1'b1;
    end
  end

  // The trigger row is the first row written after the trigger; records still in the
  // pipeline at that moment (tapped before it) land at or after it and carry earlier stamps.
  always @(posedge clk) begin
    if (rst || arm_now) begin
      trg_row_reg    <= {ROW_W{1'b0}};
      trg_before_reg <= {CNT_W{1'b0}};
      trg_time_reg   <= {TS_W{1'b0}};
    end else if (trg_fire) begin
      trg_row_reg    <= wr_row_now;
      trg_before_reg <= written_now;
      trg_time_reg   <= ts_reg;
    end
  end

  always @(posedge clk) begin
    if (rst || arm_now) begin
      wr_row_reg  <= {ROW_W{1'b0}};
      written_reg <= {CNT_W{1'b0}};
    end else begin
      wr_row_reg  <= wr_row_now;
      written_reg <= written_now;
    end
  end

  // -------------------------------------------------------------------------------------------
  // Taps and filters. A tap registers the source's pulse and body; the filter decides in the
  // next cycle, and a passing record waits in its source's hold register.
  // -------------------------------------------------------------------------------------------
  reg  [  NSRC-1:0] tap_valid_reg;
  reg  [BODY_W-1:0] tap_body_reg                  [0:NSRC-1];
  reg  [  TS_W-1:0] tap_ts_reg;
  reg  [  NSRC-1:0] hold_valid_reg;
  reg  [ REC_W-1:0] hold_rec_reg                  [0:NSRC-1];
  wire [  NSRC-1:0] grant;
  wire              fifo_s_ready;
  wire              take = |grant && fifo_s_ready;
  wire [  NSRC-1:0] pass;
  wire [  NSRC-1:0] lost;
  wire [  NSRC-1:0] load;

  always @(posedge clk) begin
    if (rst) tap_valid_reg <= {NSRC{1'b0}};
    else tap_valid_reg <= src_valid & src_en_reg & {NSRC{recording_reg}};
  end

  always @(posedge clk) begin
    if (|src_valid) tap_ts_reg <= ts_reg;
  end

  genvar i;
  generate
    for (i = 0; i < NSRC; i = i + 1) begin : g_src
      localparam [SRC_W-1:0] SRC_ID = i;
      wire [BODY_W-1:0] body = tap_body_reg[i];
      wire              qpn_ok = ~|((body[B_QPN+:24] ^ qpn_val_reg) & qpn_mask_reg);
      wire              opc_ok = !OPC_SRC[i] || ~|((body[B_OPC+:8] ^ opc_val_reg) & opc_mask_reg);
      wire              hold_free = !hold_valid_reg[i] || (take && grant[i]);

      assign pass[i] = tap_valid_reg[i] && qpn_ok && opc_ok;
      assign lost[i] = pass[i] && !hold_free;
      assign load[i] = pass[i] && hold_free;

      always @(posedge clk) begin
        if (src_valid[i]) tap_body_reg[i] <= src_body[BODY_W*i+:BODY_W];
      end

      always @(posedge clk) begin
        if (rst || arm_now) hold_valid_reg[i] <= 1'b0;
        else if (load[i]) hold_valid_reg[i] <= 1'b1;
        else if (take && grant[i]) hold_valid_reg[i] <= 1'b0;
      end

      always @(posedge clk) begin
        if (load[i]) begin
          hold_rec_reg[i] <= {tap_ts_reg, SRC_ID, 5'd0, body};
        end
      end
    end
  endgenerate

  // Lost records: a sum of up to NSRC per cycle, saturating.
  reg     [3:0] lost_sum;
  integer       k;
  always @* begin
    lost_sum = 4'd0;
    for (k = 0; k < NSRC; k = k + 1) lost_sum = lost_sum + {3'd0, lost[k]};
  end

  always @(posedge clk) begin
    if (rst || arm_now) lost_reg <= 32'd0;
    else if (lost_sum != 4'd0 && lost_reg != 32'hFFFF_FFFF) begin
      lost_reg <= (lost_reg > 32'hFFFF_FFFF - 32'd8) ? 32'hFFFF_FFFF : lost_reg + {28'd0, lost_sum};
    end
  end

  // -------------------------------------------------------------------------------------------
  // Oldest-first arbiter, FIFO and RAM writer. Every source's record reaches its hold register
  // the same number of cycles after its tap, so the order of loads is the order of stamps. An
  // age matrix keeps that order among the full hold registers: older_reg[i][j] is set when
  // hold register i was loaded before j (loads in one cycle, with equal stamps, are ordered by
  // source number), and the grant goes to the full register older than every other full one.
  // Rows are therefore written in stamp order.
  // -------------------------------------------------------------------------------------------
  reg [        NSRC-1:0] older_reg [0:NSRC-1];
  reg [$clog2(NSRC)-1:0] grant_idx;
  genvar j;
  generate
    for (i = 0; i < NSRC; i = i + 1) begin : g_age
      for (j = 0; j < NSRC; j = j + 1) begin : g_age_col
        if (i == j) begin : g_diag
          always @(posedge clk) older_reg[i][j] <= 1'b0;
        end else begin : g_pair
          always @(posedge clk) begin
            if (rst) older_reg[i][j] <= 1'b0;
            else if (load[i]) older_reg[i][j] <= load[j] && (i < j);
            else if (load[j]) older_reg[i][j] <= 1'b1;
          end
        end
      end
      assign grant[i] = hold_valid_reg[i] && &(older_reg[i] | ~hold_valid_reg | (1 << i));
    end
  endgenerate

  integer gi;
  always @* begin
    grant_idx = {$clog2(NSRC) {1'b0}};
    for (gi = 0; gi < NSRC; gi = gi + 1) begin
      if (grant[gi]) grant_idx = gi[$clog2(NSRC)-1:0];
    end
  end

  wire             fifo_m_valid;
  wire [REC_W-1:0] fifo_m_data;
  wire             fifo_m_ready;
  wire [      2:0] fifo_count;

  omr_sync_fifo #(
      .WIDTH(REC_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(take),
      .s_ready(fifo_s_ready),
      .s_data (hold_rec_reg[grant_idx]),
      .m_valid(fifo_m_valid),
      .m_ready(fifo_m_ready),
      .m_data (fifo_m_data),
      .count  (fifo_count)
  );

  // The readout has priority on the RAM port for its one cycle; the FIFO absorbs the writer's
  // records meanwhile. While nothing records, the FIFO head is discarded.
  reg  rd_pend_reg;
  wire rd_go = rd_pend_reg;
  assign ram_wr       = fifo_m_valid && !rd_go && recording_reg;
  assign fifo_m_ready = ram_wr || (fifo_m_valid && !recording_reg);
  assign pipe_empty   = !fifo_m_valid && !(|hold_valid_reg) && !(|tap_valid_reg);

  wire [REC_W-1:0] ram_rdata;
  omr_ram_1rw #(
      .WIDTH(REC_W),
      .DEPTH(DEPTH),
      .LANES(1)
  ) u_ram (
      .clk  (clk),
      .en   (ram_wr || rd_go),
      .we   (!rd_go),
      .wmask(1'b1),
      .addr (rd_go ? rd_row_reg : wr_row_reg),
      .wdata(fifo_m_data),
      .rdata(ram_rdata)
  );

  // -------------------------------------------------------------------------------------------
  // Readout: a write of RD_ROW reads that row; RD_DATA holds it once STATUS.READ_BUSY clears.
  // -------------------------------------------------------------------------------------------
  reg             rd_cap_reg;
  reg [REC_W-1:0] rd_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      rd_pend_reg <= 1'b0;
      rd_cap_reg  <= 1'b0;
    end else begin
      rd_pend_reg <= reg_wr && (s_reg_addr == R_RD_ROW) && s_reg_wstrb[0];
      rd_cap_reg  <= rd_pend_reg;
    end
  end

  always @(posedge clk) begin
    if (rd_cap_reg) rd_data_reg <= ram_rdata;
  end

  // -------------------------------------------------------------------------------------------
  // Valid rows: pre = min(PRE, rows written before the trigger, DEPTH - POST), so that the
  // post-trigger rows never overwrite a row reported as valid. Registered in two steps.
  // -------------------------------------------------------------------------------------------
  reg  [CNT_W-1:0] pre_a_reg;
  reg  [CNT_W-1:0] pre_avail_reg;
  reg  [ROW_W-1:0] start_reg;
  reg  [CNT_W-1:0] count_reg;
  wire [CNT_W-1:0] pre_w = {1'b0, pre_reg};
  wire [CNT_W-1:0] room_w = DEPTH_CNT - {1'b0, post_reg};

  always @(posedge clk) begin
    pre_a_reg     <= (pre_w < trg_before_reg) ? pre_w : trg_before_reg;
    pre_avail_reg <= (pre_a_reg < room_w) ? pre_a_reg : room_w;
    start_reg     <= trg_row_reg - pre_avail_reg[ROW_W-1:0];
    count_reg     <= pre_avail_reg + post_done_reg;
  end

  // -------------------------------------------------------------------------------------------
  // Register reads
  // -------------------------------------------------------------------------------------------
  reg [31:0] rdata_next;
  reg        err_next;

  always @* begin
    rdata_next = 32'd0;
    err_next   = 1'b0;
    if (s_reg_addr[7:4] == R_RD_DATA_PAGE) begin
      rdata_next = rd_data_reg[32*s_reg_addr[3:2]+:32];
      err_next   = s_reg_we;
    end else begin
      case (s_reg_addr)
        R_CTRL:   rdata_next = {31'd0, recording_reg || arm_pend_reg};
        R_SRC:    rdata_next = {{(32 - NSRC) {1'b0}}, src_en_reg};
        R_QPN:    rdata_next = {8'd0, qpn_val_reg};
        R_QMASK:  rdata_next = {8'd0, qpn_mask_reg};
        R_OPC:    rdata_next = {16'd0, opc_mask_reg, opc_val_reg};
        R_TRIG:   rdata_next = {23'd0, trg_ev_en_reg, trg_sel_reg};
        R_PRE:    rdata_next = {{(32 - ROW_W) {1'b0}}, pre_reg};
        R_POST:   rdata_next = {{(32 - ROW_W) {1'b0}}, post_reg};
        R_STATUS: begin
          rdata_next = {
            {(16 - ROW_W) {1'b0}},
            wr_row_reg,
            11'd0,
            rd_pend_reg || rd_cap_reg,
            arm_pend_reg,
            done_reg,
            triggered_reg,
            recording_reg
          };
          err_next = s_reg_we;
        end
        R_START: begin
          rdata_next = {{(32 - ROW_W) {1'b0}}, start_reg};
          err_next   = s_reg_we;
        end
        R_COUNT: begin
          rdata_next = {{(32 - CNT_W) {1'b0}}, count_reg};
          err_next   = s_reg_we;
        end
        R_TRG_ROW: begin
          rdata_next = {{(32 - ROW_W) {1'b0}}, trg_row_reg};
          err_next   = s_reg_we;
        end
        R_TRG_TIME: begin
          rdata_next = trg_time_reg;
          err_next   = s_reg_we;
        end
        R_LOST: begin
          rdata_next = lost_reg;
          err_next   = s_reg_we;
        end
        R_RD_ROW: rdata_next = {{(32 - ROW_W) {1'b0}}, rd_row_reg};
        R_DEPTH: begin
          rdata_next = DEPTH_W32;
          err_next   = s_reg_we;
        end
        default:  err_next = 1'b1;
      endcase
    end
  end

  assign wr_word    = `OMR_WMERGE(rdata_next, s_reg_wdata, s_reg_wstrb);
  assign reg_rdata  = rdata_next;
  assign reg_err    = err_next;

  assign ev_trigger = trg_fire;
  assign ev_lost    = |lost;

  // The FIFO's fill level is not needed: the writer takes the head whenever it can.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_trace = ^{fifo_count, wr_word[31:24]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
