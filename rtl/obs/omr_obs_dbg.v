// omr_obs_dbg: the debug window of the observability unit. One read at a time of a context
//   line or way (the context cache's debug client), a descriptor cell and slot (SQ or RQ), a
//   key or page cache slot, or a timer-wheel slot or entry, through each unit's debug port.
// Function: a start samples the target and index; an index outside a target's size (targets
//   2 to 7) is refused in the next cycle with the range and error flags and a zero answer.
//   Otherwise the request goes to the unit and the window is busy until the unit's answer,
//   which replaces the 32 answer words and the information word.
// Latency: a context request is offered the cycle after the start and held until taken; the
//   other targets' requests are a one-cycle pulse the cycle after the start, which the unit
//   latches. An answer is captured in its cycle; busy falls in the next.
// Handshakes: m_ctx_req valid/ready; m_desc, m_ktu and m_whl requests are pulses; every
//   answer is a pulse without ready (one request in flight, so nothing else can answer).
`include "omr_defs.vh"

module omr_obs_dbg #(
    parameter integer QID_W        = 15,
    parameter integer NUM_QP       = 16384,
    parameter integer DESC_CELLS   = 256,
    parameter integer DESC_SLOTS   = 8,
    parameter integer RQ_CELLS     = 256,
    parameter integer RQ_SLOTS     = 4,
    parameter integer KEY_ENTRIES  = 128,
    parameter integer PAGE_ENTRIES = 256,
    parameter integer TIMER_SLOTS  = 1024
) (
    input  wire                       clk,              // clock
    input  wire                       rst,              // synchronous reset, active high
    // start and result, to the register decode
    input  wire                       start,            // DBG_CMD bit 0 written
    input  wire [                2:0] start_target,     // DBG_TARGET
    input  wire [               23:0] start_index,      // DBG_INDEX
    output wire                       busy,             // DBG_STATUS[0]
    output wire                       err,              // DBG_STATUS[1]
    output wire                       range_err,        // DBG_STATUS[2]
    output wire [               31:0] info,             // DBG_INFO
    output wire [`OMR_CTX_LINE_W-1:0] data,             // DBG_DATA, word w at [32*w +: 32]
    // context cache debug client
    output wire                       m_ctx_req_valid,  // request
    input  wire                       m_ctx_req_ready,  // taken
    output wire [          QID_W-1:0] m_ctx_req_qid,    // queue, or {set, way}
    output wire [  `OMR_CTX_OP_W-1:0] m_ctx_req_op,     // READ or DBG_WAY
    input  wire                       s_ctx_rsp_valid,  // response
    input  wire [`OMR_CTX_LINE_W-1:0] s_ctx_rsp_data,   // line
    input  wire                       s_ctx_rsp_err,    // fill error
    input  wire [`OMR_CTX_INFO_W-1:0] s_ctx_rsp_info,   // information
    // descriptor cache debug port
    output wire                       m_desc_req,       // request (pulse)
    output wire                       m_desc_rq,        // 1: RQ array, 0: SQ array
    output wire [               15:0] m_desc_cell,      // cell
    output wire [                7:0] m_desc_slot,      // slot
    input  wire                       s_desc_valid,     // answer (pulse)
    input  wire [               31:0] s_desc_own,       // owner word
    input  wire [               31:0] s_desc_win,       // window word
    input  wire [               15:0] s_desc_fend,      // fill end
    input  wire [     `OMR_BLK_W-1:0] s_desc_data,      // block
    // key unit debug port
    output wire                       m_ktu_req,        // request (pulse)
    output wire                       m_ktu_page,       // 1: page cache, 0: key cache
    output wire [               23:0] m_ktu_slot,       // slot
    input  wire                       s_ktu_valid,      // answer (pulse)
    input  wire [              223:0] s_ktu_entry,      // slot content, seven words
    // timer wheel debug port
    output wire                       m_whl_req,        // request (pulse)
    output wire                       m_whl_entry,      // 1: entry, 0: slot
    output wire [               15:0] m_whl_index,      // slot or entry
    input  wire                       s_whl_valid,      // answer (pulse)
    input  wire [               15:0] s_whl_ptr,        // [15] valid, [14:0] entry
    input  wire [               15:0] s_whl_now         // tick count
);

  localparam integer LINE_W = `OMR_CTX_LINE_W;
  localparam integer QP_W = $clog2(NUM_QP);
  localparam [2:0] T_CTX_QID = 3'd0;
  localparam [2:0] T_CTX_WAY = 3'd1;
  localparam [2:0] T_SQ = 3'd2;
  localparam [2:0] T_RQ = 3'd3;
  localparam [2:0] T_KEY = 3'd4;
  localparam [2:0] T_PAGE = 3'd5;
  localparam [2:0] T_WSLOT = 3'd6;
  localparam [2:0] T_WENT = 3'd7;

  generate
    if (QID_W > 24 || QP_W > 23 || (1 << QP_W) != NUM_QP) begin : g_bad_qp
      $error("omr_obs_dbg: NUM_QP must be a power of two that fits the 24-bit index");
    end
    if (DESC_SLOTS > 256 || RQ_SLOTS > 256 || DESC_CELLS > 65536 || RQ_CELLS > 65536)
    begin : g_bad_desc
      $error("omr_obs_dbg: descriptor sizes above the index fields");
    end
    if (TIMER_SLOTS > 32768 || 2 * NUM_QP > 32768) begin : g_bad_whl
      $error("omr_obs_dbg: wheel sizes above the 15-bit entry field");
    end
  endgenerate

  // ------------------------------------------------------------------------------------------
  // Range check of the start
  // ------------------------------------------------------------------------------------------
  reg in_range;

  always @* begin
    case (start_target)
      T_SQ:
      in_range = ({16'd0, start_index[15:0]} < DESC_CELLS) &&
          ({24'd0, start_index[23:16]} < DESC_SLOTS);
      T_RQ:
      in_range = ({16'd0, start_index[15:0]} < RQ_CELLS) &&
          ({24'd0, start_index[23:16]} < RQ_SLOTS);
      T_KEY: in_range = ({8'd0, start_index} < KEY_ENTRIES);
      T_PAGE: in_range = ({8'd0, start_index} < PAGE_ENTRIES);
      T_WSLOT: in_range = ({8'd0, start_index} < TIMER_SLOTS);
      T_WENT: in_range = ({8'd0, start_index} < 2 * NUM_QP);
      default: in_range = 1'b1;
    endcase
  end

  // ------------------------------------------------------------------------------------------
  // Read state
  // ------------------------------------------------------------------------------------------
  reg [2:0] tgt_reg;
  reg [23:0] idx_reg;
  reg busy_reg;
  reg bad_reg;  // the read in flight is a range refusal
  reg ctx_req_reg;
  reg pulse_reg;
  reg err_reg;
  reg rng_reg;
  reg [31:0] info_reg;
  reg [LINE_W-1:0] data_reg;
  wire go = start && !busy_reg;
  wire is_ctx = (tgt_reg == T_CTX_QID) || (tgt_reg == T_CTX_WAY);
  wire is_desc = (tgt_reg == T_SQ) || (tgt_reg == T_RQ);
  wire is_ktu = (tgt_reg == T_KEY) || (tgt_reg == T_PAGE);
  wire is_whl = (tgt_reg == T_WSLOT) || (tgt_reg == T_WENT);
  wire                    ans = busy_reg && !bad_reg && ((is_ctx && s_ctx_rsp_valid) ||
      (is_desc && s_desc_valid) || (is_ktu && s_ktu_valid) || (is_whl && s_whl_valid));
  wire done = ans || (busy_reg && bad_reg);

  always @(posedge clk) begin
    if (go) begin
      tgt_reg <= start_target;
      idx_reg <= start_index;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      busy_reg    <= 1'b0;
      bad_reg     <= 1'b0;
      ctx_req_reg <= 1'b0;
      pulse_reg   <= 1'b0;
      err_reg     <= 1'b0;
      rng_reg     <= 1'b0;
    end else begin
      pulse_reg <= go && in_range && (start_target != T_CTX_QID) && (start_target != T_CTX_WAY);
      if (go) begin
        busy_reg    <= 1'b1;
        bad_reg     <= !in_range;
        ctx_req_reg <= in_range && ((start_target == T_CTX_QID) || (start_target == T_CTX_WAY));
      end else begin
        if (ctx_req_reg && m_ctx_req_ready) ctx_req_reg <= 1'b0;
        if (done) begin
          busy_reg <= 1'b0;
          bad_reg  <= 1'b0;
          err_reg  <= bad_reg || (is_ctx && s_ctx_rsp_err);
          rng_reg  <= bad_reg;
        end
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Answer words
  // ------------------------------------------------------------------------------------------
  reg [LINE_W-1:0] ans_data;
  reg [      31:0] ans_info;

  always @* begin
    ans_data = {LINE_W{1'b0}};
    ans_info = 32'd0;
    if (!bad_reg) begin
      if (is_ctx) begin
        ans_data = s_ctx_rsp_data;
        ans_info = {{(32 - `OMR_CTX_INFO_W) {1'b0}}, s_ctx_rsp_info};
      end else if (is_desc) begin
        ans_data[0+:`OMR_BLK_W] = s_desc_data;
        ans_data[32*16+:32]     = s_desc_own;
        ans_data[32*17+:32]     = s_desc_win;
        ans_data[32*18+:16]     = s_desc_fend;
      end else if (is_ktu) begin
        ans_data[0+:224] = s_ktu_entry;
      end else begin
        ans_data[0+:16] = s_whl_ptr;
        ans_info[15:0]  = s_whl_now;
        if (tgt_reg == T_WENT) begin
          ans_data[32+31]    = idx_reg[QP_W];
          ans_data[32+:QP_W] = idx_reg[QP_W-1:0];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (done) begin
      data_reg <= ans_data;
      info_reg <= ans_info;
    end
  end

  assign busy            = busy_reg;
  assign err             = err_reg;
  assign range_err       = rng_reg;
  assign info            = info_reg;
  assign data            = data_reg;
  assign m_ctx_req_valid = ctx_req_reg;
  assign m_ctx_req_qid   = idx_reg[QID_W-1:0];
  assign m_ctx_req_op    = (tgt_reg == T_CTX_WAY) ? `OMR_CTX_OP_DBG_WAY : `OMR_CTX_OP_READ;
  assign m_desc_req      = pulse_reg && is_desc;
  assign m_desc_rq       = (tgt_reg == T_RQ);
  assign m_desc_cell     = idx_reg[15:0];
  assign m_desc_slot     = idx_reg[23:16];
  assign m_ktu_req       = pulse_reg && is_ktu;
  assign m_ktu_page      = (tgt_reg == T_PAGE);
  assign m_ktu_slot      = idx_reg;
  assign m_whl_req       = pulse_reg && is_whl;
  assign m_whl_entry     = (tgt_reg == T_WENT);
  assign m_whl_index     = idx_reg[15:0];

endmodule
