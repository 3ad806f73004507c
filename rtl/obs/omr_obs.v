// omr_obs: observability unit. 64 event counters of 48 bits, each selecting one bit of the
//   256-bit event bus; one register write copies all 64 into their snapshots and clears them
//   in the same cycle (omr_obs_cnt, counts and snapshots in RAM); the trace buffer
//   (omr_obs_trace, its sources from omr_obs_tap); and the debug window (omr_obs_dbg).
// Timing: the event bus is registered; an event is in every snapshot taken from the second
//   cycle after its pulse on; a snapshot one cycle after the pulse or earlier counts it after
//   its clear.
// Register bus: an access answers on the next cycle, but for a snapshot read (three cycles or
//   more) and a SNAPSHOT write (two or more), which wait while the counters' snapshot sweep of
//   an earlier SNAPSHOT runs (at most 34 cycles), and a select write, which waits for its
//   counter's next visit (at most 34 cycles). The debug window (omr_obs_dbg) starts a read
//   on a write of DBG_CMD; DBG_STATUS[0] is high until the answer is in DBG_DATA.
// The trace page (0x600..0x6FF) is answered by omr_obs_trace in the same cycle structure.
`include "omr_defs.vh"

module omr_obs #(
    parameter integer QID_W        = 15,
    parameter integer TRACE_DEPTH  = 4096,
    parameter integer NUM_QP       = 16384,
    parameter integer DESC_CELLS   = 256,
    parameter integer DESC_SLOTS   = 8,
    parameter integer RQ_CELLS     = 256,
    parameter integer RQ_SLOTS     = 4,
    parameter integer KEY_ENTRIES  = 128,
    parameter integer PAGE_ENTRIES = 256,
    parameter integer TIMER_SLOTS  = 1024
) (
    input  wire                       clk,
    input  wire                       rst,
    // Event bus: unit u at bits [16*u +: 16]
    input  wire [   `OMR_EVBUS_W-1:0] ev_bus,
    // Register bus of the observability block
    input  wire                       s_reg_valid,
    input  wire                       s_reg_we,
    input  wire [`OMR_RB_BLOCK_W-1:0] s_reg_addr,
    input  wire [               31:0] s_reg_wdata,
    input  wire [                3:0] s_reg_wstrb,
    output wire                       m_reg_ack,
    output wire [               31:0] m_reg_rdata,
    output wire                       m_reg_err,
    // Debug client of the context cache
    output wire                       m_ctx_req_valid,
    input  wire                       m_ctx_req_ready,
    output wire [          QID_W-1:0] m_ctx_req_qid,
    output wire [  `OMR_CTX_OP_W-1:0] m_ctx_req_op,
    output wire [     `OMR_TAG_W-1:0] m_ctx_req_tag,
    output wire [`OMR_CTX_LINE_W-1:0] m_ctx_req_wdata,
    output wire [`OMR_CTX_MASK_W-1:0] m_ctx_req_wmask,
    input  wire                       s_ctx_rsp_valid,
    input  wire [     `OMR_TAG_W-1:0] s_ctx_rsp_tag,
    input  wire [`OMR_CTX_LINE_W-1:0] s_ctx_rsp_data,
    input  wire                       s_ctx_rsp_err,
    input  wire [`OMR_CTX_INFO_W-1:0] s_ctx_rsp_info,
    // Debug ports of the descriptor cache, the key unit and the timer wheel (pulses)
    output wire                       m_desc_req,
    output wire                       m_desc_rq,
    output wire [               15:0] m_desc_cell,
    output wire [                7:0] m_desc_slot,
    input  wire                       s_desc_valid,
    input  wire [               31:0] s_desc_own,
    input  wire [               31:0] s_desc_win,
    input  wire [               15:0] s_desc_fend,
    input  wire [     `OMR_BLK_W-1:0] s_desc_data,
    output wire                       m_ktu_req,
    output wire                       m_ktu_page,
    output wire [               23:0] m_ktu_slot,
    input  wire                       s_ktu_valid,
    input  wire [              223:0] s_ktu_entry,
    output wire                       m_whl_req,
    output wire                       m_whl_entry,
    output wire [               15:0] m_whl_index,
    input  wire                       s_whl_valid,
    input  wire [               15:0] s_whl_ptr,
    input  wire [               15:0] s_whl_now,
    // Trace sources: channels taken at the top level (valid && ready)
    input  wire [                2:0] trc_txhd_fire,
    input  wire [    3*`OMR_HD_W-1:0] trc_txhd_desc,
    input  wire [                2:0] trc_rxpd_fire,
    input  wire [   3*`OMR_RPD_W-1:0] trc_rxpd_desc,
    input  wire                       trc_dsp_fire,
    input  wire [          QID_W-1:0] trc_dsp_qid,
    input  wire [                1:0] trc_dsp_cls,
    input  wire [                7:0] trc_dsp_burst,
    input  wire [     `OMR_IDX_W-1:0] trc_dsp_pi,
    input  wire                       trc_fill_fire,
    input  wire [    `OMR_ADDR_W-1:0] trc_fill_addr,
    input  wire [    `OMR_ADDR_W-1:0] cfg_ctx_base,
    // Own events
    output wire [      `OMR_EV_W-1:0] ev_pulse
);

  localparam integer NCNT = 64;
  localparam integer CNT_W = 48;
  localparam integer SEL_W = 8;
  // Register offsets in the block
  localparam [3:0] R_SEL_PAGE = 4'h0;  // 0x000..0x0FC counter selects
  localparam [11:0] R_SNAPSHOT = 12'h100;
  localparam [3:0] R_SNAP_PAGE0 = 4'h2;  // 0x200..0x3FC snapshots, lo/hi pairs
  localparam [3:0] R_SNAP_PAGE1 = 4'h3;
  localparam [11:0] R_DBG_TARGET = 12'h500;
  localparam [11:0] R_DBG_INDEX = 12'h504;
  localparam [11:0] R_DBG_CMD = 12'h508;
  localparam [11:0] R_DBG_STATUS = 12'h50C;
  localparam [11:0] R_DBG_INFO = 12'h510;
  localparam [4:0] R_DBG_DATA_PAGE = 5'h0B;  // 0x580..0x5FC: 32 words of the line
  localparam [3:0] R_TRC_PAGE = 4'h6;  // 0x600..0x6FF: trace buffer
  // Events
  localparam integer EV_SNAPSHOT = 0;
  localparam integer EV_DBG_READ = 1;
  localparam integer EV_TRC_TRIGGER = 2;
  localparam integer EV_TRC_LOST = 3;

  generate
    if (QID_W > 24) begin : g_bad_qid
      $error("omr_obs: QID_W above the 24-bit debug index");
    end
  endgenerate

  // -------------------------------------------------------------------------------------------
  // Counters
  // -------------------------------------------------------------------------------------------
  reg [`OMR_EVBUS_W-1:0] ev_bus_reg;

  wire reg_wr = s_reg_valid && s_reg_we;
  // A write merges its strobed bytes into the addressed register's value as it reads back;
  // SNAPSHOT and DBG_CMD read as zero, so they act only when byte 0 is strobed. The trace page
  // merges its own writes.
  wire [31:0] wr_word;
  wire sel_page = (s_reg_addr[11:8] == R_SEL_PAGE);
  wire sel_wr = reg_wr && sel_page;
  wire [5:0] sel_idx = s_reg_addr[7:2];
  wire snap_page = (s_reg_addr[11:8] == R_SNAP_PAGE0) || (s_reg_addr[11:8] == R_SNAP_PAGE1);
  // Accesses that wait for the counters: a snapshot read, a SNAPSHOT write of 1, a select write.
  wire snap_rd_req = s_reg_valid && !s_reg_we && snap_page;
  wire snap_wr_req = reg_wr && (s_reg_addr == R_SNAPSHOT) && wr_word[0];
  wire cnt_busy;
  wire snapshot;
  wire snap_rd;
  wire sel_done;
  wire [SEL_W-1:0] sel_rdata;
  wire [CNT_W-1:0] snap_val;

  always @(posedge clk) begin
    if (rst) ev_bus_reg <= {`OMR_EVBUS_W{1'b0}};
    else ev_bus_reg <= ev_bus;
  end

  // A waiting access is taken once the counters are idle; a read's word is on snap_val in the
  // next cycle and answered in the one after.
  reg        wait_reg;
  reg        wait_wr_reg;
  reg  [5:0] wait_idx_reg;
  reg        wait_hi_reg;
  reg        snap_rd_reg;
  wire       wait_go = wait_reg && !cnt_busy;

  omr_obs_cnt #(
      .NCNT (NCNT),
      .CNT_W(CNT_W),
      .NEV  (`OMR_EVBUS_W),
      .BANKS(2)
  ) u_cnt (
      .clk       (clk),
      .rst       (rst),
      .ev        (ev_bus_reg),
      .sel_wr    (sel_wr),
      .sel_idx   (sel_idx),
      .sel_wdata (wr_word[SEL_W-1:0]),
      .sel_done  (sel_done),
      .sel_rd_idx(sel_idx),
      .sel_rdata (sel_rdata),
      .snapshot  (snapshot),
      .busy      (cnt_busy),
      .rd_en     (snap_rd),
      .rd_idx    (wait_idx_reg),
      .rd_data   (snap_val)
  );


  assign snapshot = wait_go && wait_wr_reg;
  assign snap_rd  = wait_go && !wait_wr_reg;

  always @(posedge clk) begin
    if (rst) begin
      wait_reg    <= 1'b0;
      snap_rd_reg <= 1'b0;
    end else begin
      if (snap_rd_req || snap_wr_req) wait_reg <= 1'b1;
      else if (wait_go) wait_reg <= 1'b0;
      snap_rd_reg <= snap_rd;
    end
  end

  always @(posedge clk) begin
    if (snap_rd_req || snap_wr_req) begin
      wait_wr_reg  <= snap_wr_req;
      wait_idx_reg <= s_reg_addr[8:3];
      wait_hi_reg  <= s_reg_addr[2];
    end
  end

  // -------------------------------------------------------------------------------------------
  // Debug window
  // -------------------------------------------------------------------------------------------
  reg [2:0] dbg_target_reg;
  reg [23:0] dbg_index_reg;
  wire dbg_busy;
  wire dbg_err;
  wire dbg_range;
  wire [31:0] dbg_info;
  wire [`OMR_CTX_LINE_W-1:0] dbg_data;
  wire dbg_start = reg_wr && (s_reg_addr == R_DBG_CMD) && wr_word[0] && !dbg_busy;

  always @(posedge clk) begin
    if (rst) begin
      dbg_target_reg <= 3'd0;
      dbg_index_reg  <= 24'd0;
    end else begin
      if (reg_wr && s_reg_addr == R_DBG_TARGET) dbg_target_reg <= wr_word[2:0];
      if (reg_wr && s_reg_addr == R_DBG_INDEX) dbg_index_reg <= wr_word[23:0];
    end
  end

  omr_obs_dbg #(
      .QID_W       (QID_W),
      .NUM_QP      (NUM_QP),
      .DESC_CELLS  (DESC_CELLS),
      .DESC_SLOTS  (DESC_SLOTS),
      .RQ_CELLS    (RQ_CELLS),
      .RQ_SLOTS    (RQ_SLOTS),
      .KEY_ENTRIES (KEY_ENTRIES),
      .PAGE_ENTRIES(PAGE_ENTRIES),
      .TIMER_SLOTS (TIMER_SLOTS)
  ) u_dbg (
      .clk            (clk),
      .rst            (rst),
      .start          (dbg_start),
      .start_target   (dbg_target_reg),
      .start_index    (dbg_index_reg),
      .busy           (dbg_busy),
      .err            (dbg_err),
      .range_err      (dbg_range),
      .info           (dbg_info),
      .data           (dbg_data),
      .m_ctx_req_valid(m_ctx_req_valid),
      .m_ctx_req_ready(m_ctx_req_ready),
      .m_ctx_req_qid  (m_ctx_req_qid),
      .m_ctx_req_op   (m_ctx_req_op),
      .s_ctx_rsp_valid(s_ctx_rsp_valid),
      .s_ctx_rsp_data (s_ctx_rsp_data),
      .s_ctx_rsp_err  (s_ctx_rsp_err),
      .s_ctx_rsp_info (s_ctx_rsp_info),
      .m_desc_req     (m_desc_req),
      .m_desc_rq      (m_desc_rq),
      .m_desc_cell    (m_desc_cell),
      .m_desc_slot    (m_desc_slot),
      .s_desc_valid   (s_desc_valid),
      .s_desc_own     (s_desc_own),
      .s_desc_win     (s_desc_win),
      .s_desc_fend    (s_desc_fend),
      .s_desc_data    (s_desc_data),
      .m_ktu_req      (m_ktu_req),
      .m_ktu_page     (m_ktu_page),
      .m_ktu_slot     (m_ktu_slot),
      .s_ktu_valid    (s_ktu_valid),
      .s_ktu_entry    (s_ktu_entry),
      .m_whl_req      (m_whl_req),
      .m_whl_entry    (m_whl_entry),
      .m_whl_index    (m_whl_index),
      .s_whl_valid    (s_whl_valid),
      .s_whl_ptr      (s_whl_ptr),
      .s_whl_now      (s_whl_now)
  );

  assign m_ctx_req_tag   = {`OMR_TAG_W{1'b0}};
  assign m_ctx_req_wdata = {`OMR_CTX_LINE_W{1'b0}};
  assign m_ctx_req_wmask = {`OMR_CTX_MASK_W{1'b0}};

  // -------------------------------------------------------------------------------------------
  // Trace buffer
  // -------------------------------------------------------------------------------------------
  wire [     7:0] trc_src_valid;
  wire [8*88-1:0] trc_src_body;
  wire [    31:0] trc_rdata;
  wire            trc_err;
  wire            trc_ev_trigger;
  wire            trc_ev_lost;
  wire            trc_sel = (s_reg_addr[11:8] == R_TRC_PAGE);

  omr_obs_tap #(
      .QID_W(QID_W)
  ) u_tap (
      .clk         (clk),
      .rst         (rst),
      .txhd_fire   (trc_txhd_fire),
      .txhd_desc   (trc_txhd_desc),
      .rxpd_fire   (trc_rxpd_fire),
      .rxpd_desc   (trc_rxpd_desc),
      .dsp_fire    (trc_dsp_fire),
      .dsp_qid     (trc_dsp_qid),
      .dsp_cls     (trc_dsp_cls),
      .dsp_burst   (trc_dsp_burst),
      .dsp_pi      (trc_dsp_pi),
      .fill_fire   (trc_fill_fire),
      .fill_addr   (trc_fill_addr),
      .cfg_ctx_base(cfg_ctx_base),
      .src_valid   (trc_src_valid),
      .src_body    (trc_src_body)
  );

  omr_obs_trace #(
      .DEPTH  (TRACE_DEPTH),
      .NSRC   (8),
      .OPC_SRC(8'h1F)
  ) u_trace (
      .clk        (clk),
      .rst        (rst),
      .src_valid  (trc_src_valid),
      .src_body   (trc_src_body),
      .ev_bus     (ev_bus_reg),
      .s_reg_valid(s_reg_valid && trc_sel),
      .s_reg_we   (s_reg_we),
      .s_reg_addr (s_reg_addr[7:0]),
      .s_reg_wdata(s_reg_wdata),
      .s_reg_wstrb(s_reg_wstrb),
      .reg_rdata  (trc_rdata),
      .reg_err    (trc_err),
      .ev_trigger (trc_ev_trigger),
      .ev_lost    (trc_ev_lost)
  );

  // -------------------------------------------------------------------------------------------
  // Register reads
  // -------------------------------------------------------------------------------------------
  reg        ack_reg;
  reg        err_reg;
  reg [31:0] rdata_reg;
  reg [31:0] rdata_next;
  reg        err_next;

  always @* begin
    rdata_next = 32'd0;
    err_next   = 1'b0;
    if (s_reg_addr[11:8] == R_SEL_PAGE) begin
      rdata_next = {{(32 - SEL_W) {1'b0}}, sel_rdata};
    end else if (snap_page) begin
      // A read is answered from the counters (below); a write is refused.
      err_next = s_reg_we;
    end else if (trc_sel) begin
      rdata_next = trc_rdata;
      err_next   = trc_err;
    end else if (s_reg_addr[11:7] == R_DBG_DATA_PAGE) begin
      rdata_next = dbg_data[32*s_reg_addr[6:2]+:32];
      err_next   = s_reg_we;
    end else begin
      case (s_reg_addr)
        R_SNAPSHOT:   rdata_next = 32'd0;
        R_DBG_TARGET: rdata_next = {29'd0, dbg_target_reg};
        R_DBG_INDEX:  rdata_next = {8'd0, dbg_index_reg};
        R_DBG_CMD:    rdata_next = 32'd0;
        R_DBG_STATUS: rdata_next = {29'd0, dbg_range, dbg_err, dbg_busy};
        R_DBG_INFO: begin
          rdata_next = dbg_info;
          err_next   = s_reg_we;
        end
        default:      err_next = 1'b1;
      endcase
    end
  end

  assign wr_word = `OMR_WMERGE(rdata_next, s_reg_wdata, s_reg_wstrb);

  // Accesses that wait for the counters are answered by snapshot (its write) and by the read's
  // word (snap_rd_reg); every other access in the next cycle. The register block issues one
  // access at a time and waits for its answer, so the two never meet.
  wire direct = s_reg_valid && !snap_rd_req && !snap_wr_req && !sel_wr;

  always @(posedge clk) begin
    if (rst) begin
      ack_reg <= 1'b0;
      err_reg <= 1'b0;
    end else begin
      ack_reg <= direct || snapshot || snap_rd_reg || sel_done;
      err_reg <= direct && err_next;
    end
  end

  always @(posedge clk) begin
    if (direct) begin
      rdata_reg <= s_reg_we ? 32'd0 : rdata_next;
    end else if (snapshot || sel_done) begin
      rdata_reg <= 32'd0;
    end else if (snap_rd_reg) begin
      rdata_reg <= wait_hi_reg ? {16'd0, snap_val[47:32]} : snap_val[31:0];
    end
  end

  assign m_reg_ack   = ack_reg;
  assign m_reg_rdata = rdata_reg;
  assign m_reg_err   = err_reg;

  reg [`OMR_EV_W-1:0] ev_reg;
  always @(posedge clk) begin
    if (rst) begin
      ev_reg <= {`OMR_EV_W{1'b0}};
    end else begin
      ev_reg                 <= {`OMR_EV_W{1'b0}};
      ev_reg[EV_SNAPSHOT]    <= snapshot;
      ev_reg[EV_DBG_READ]    <= dbg_start;
      ev_reg[EV_TRC_TRIGGER] <= trc_ev_trigger;
      ev_reg[EV_TRC_LOST]    <= trc_ev_lost;
    end
  end
  assign ev_pulse = ev_reg;

  // The response tag is constant (one debug read at a time); register write data above the
  // fields is ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_obs = ^{s_ctx_rsp_tag, wr_word[31:24], s_reg_addr[1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
