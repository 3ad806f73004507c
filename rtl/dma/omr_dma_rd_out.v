// omr_dma_rd_out: merge stage and output FIFOs of the five read streams.
// Function: rotated ROB beats are merged per stream (omr_dma_merge) into packed beats: the
//   first requested byte in lane 0, fragments of a gather packet byte-contiguous, lanes past
//   the end zero. Each output beat enters its stream's FIFO: descriptor, context and key
//   streams (data, tag, last, err; four entries) and gather request and response streams
//   (data, keep, last, err; eight entries). out_pop returns the drain's credit for each beat
//   that leaves.
// Latency: merge and FIFO write in the cycle the beat leaves the rotator; the beat is at the
//   client port one cycle later. m_g*_nxt_valid/hdl announce, in the write cycle, a gather beat
//   written into its empty FIFO (the port's head in the next cycle).
// Handshakes: s_valid without ready (credits were taken by the drain); client ports
//   valid/ready with registered valid and data.
`include "omr_defs.vh"

module omr_dma_rd_out #(
    parameter DATA_W = 512
) (
    input  wire                        clk,                // clock
    input  wire                        rst,                // synchronous reset
    // rotated beats with their slot fields
    input  wire                        s_valid,            // beat present
    input  wire [          DATA_W-1:0] s_data,             // rotated data
    input  wire [                 2:0] s_stream,           // stream
    input  wire                        s_zero,             // zero data
    input  wire                        s_flush,            // output the accumulator
    input  wire                        s_emit,             // output a beat
    input  wire [$clog2(DATA_W/8)-1:0] s_fill,             // merge boundary
    input  wire [  $clog2(DATA_W/8):0] s_hi,               // keep lanes below
    input  wire                        s_last,             // last beat of the request or packet
    input  wire                        s_err,              // error flag
    input  wire [                 7:0] s_tag,              // client tag
    output wire [                 4:0] out_pop,            // a beat left a stream FIFO
    // descriptor read response
    output wire                        m_desc_rdr_valid,   // beat valid
    input  wire                        m_desc_rdr_ready,   // beat taken
    output wire [          DATA_W-1:0] m_desc_rdr_data,    // data, packed from lane 0
    output wire [                 7:0] m_desc_rdr_tag,     // request tag
    output wire                        m_desc_rdr_last,    // last beat of the request
    output wire                        m_desc_rdr_err,     // SLVERR or DECERR
    // context cache read response
    output wire                        m_ctx_rdr_valid,    // beat valid
    input  wire                        m_ctx_rdr_ready,    // beat taken
    output wire [          DATA_W-1:0] m_ctx_rdr_data,     // data, packed from lane 0
    output wire [                 7:0] m_ctx_rdr_tag,      // request tag
    output wire                        m_ctx_rdr_last,     // last beat of the request
    output wire                        m_ctx_rdr_err,      // SLVERR or DECERR
    // key unit walk read response
    output wire                        m_ktu_rdr_valid,    // beat valid
    input  wire                        m_ktu_rdr_ready,    // beat taken
    output wire [          DATA_W-1:0] m_ktu_rdr_data,     // data, packed from lane 0
    output wire [                 7:0] m_ktu_rdr_tag,      // request tag
    output wire                        m_ktu_rdr_last,     // last beat of the request
    output wire                        m_ktu_rdr_err,      // SLVERR or DECERR
    // gather request stream payload
    output wire                        m_greq_data_valid,  // beat valid
    input  wire                        m_greq_data_ready,  // beat taken
    output wire [          DATA_W-1:0] m_greq_data_data,   // payload
    output wire [        DATA_W/8-1:0] m_greq_data_keep,   // bytes valid
    output wire                        m_greq_data_last,   // last beat of the packet
    output wire                        m_greq_data_err,    // packet error (last beat)
    output wire [      `OMR_TXH_W-1:0] m_greq_data_hdl,    // TX buffer frame handle
    output wire                        m_greq_nxt_valid,   // a beat enters the empty FIFO
    output wire [      `OMR_TXH_W-1:0] m_greq_nxt_hdl,     // its handle (head next cycle)
    // gather response stream payload
    output wire                        m_grsp_data_valid,  // beat valid
    input  wire                        m_grsp_data_ready,  // beat taken
    output wire [          DATA_W-1:0] m_grsp_data_data,   // payload
    output wire [        DATA_W/8-1:0] m_grsp_data_keep,   // bytes valid
    output wire                        m_grsp_data_last,   // last beat of the packet
    output wire                        m_grsp_data_err,    // packet error (last beat)
    output wire [      `OMR_TXH_W-1:0] m_grsp_data_hdl,    // TX buffer frame handle
    output wire                        m_grsp_nxt_valid,   // a beat enters the empty FIFO
    output wire [      `OMR_TXH_W-1:0] m_grsp_nxt_hdl      // its handle (head next cycle)
);

  // Queues and FIFOs above 512 bits sit in register-file macros (Architecture, Timing, Area).
  localparam FIFO_FLOP_MAX = 512;
  localparam KEEP_W = DATA_W / 8;
  localparam RD_W = DATA_W + 10;
  // Gather beats carry their packet's frame handle (the request tag's low bits).
  localparam G_W = DATA_W + KEEP_W + 2 + `OMR_TXH_W;

  wire              mg_valid;
  wire [       2:0] mg_stream;
  wire [DATA_W-1:0] mg_data;
  wire [KEEP_W-1:0] mg_keep;

  omr_dma_merge #(
      .DATA_W(DATA_W),
      .NS    (5)
  ) u_merge (
      .clk     (clk),
      .s_valid (s_valid),
      .s_stream(s_stream),
      .s_data  (s_data),
      .s_zero  (s_zero),
      .s_fill  (s_fill),
      .s_lo    ({$clog2(KEEP_W) {1'b0}}),
      .s_hi    (s_hi),
      .s_emit  (s_emit),
      .s_flush (s_flush),
      .m_valid (mg_valid),
      .m_stream(mg_stream),
      .m_data  (mg_data),
      .m_keep  (mg_keep)
  );

  wire [     4:0] push;
  wire [     4:0] fq_ready;
  wire [     4:0] fq_valid;
  wire [     4:0] fq_pop;
  wire [RD_W-1:0] rd_q     [0:2];
  wire [ G_W-1:0] g_q      [0:1];
  wire [     2:0] rd_cnt   [0:2];
  wire [     3:0] g_cnt    [0:1];

  genvar s;
  generate
    for (s = 0; s < 5; s = s + 1) begin : g_push
      assign push[s] = mg_valid && (mg_stream == s);
    end
    for (s = 0; s < 3; s = s + 1) begin : g_rdq
      omr_ram_fifo #(
          .WIDTH        (RD_W),
          .DEPTH        (4),
          .RAM_HOLD     (0),
          .SYNC_TIMING  (1),
          .FLOP_MAX_BITS(FIFO_FLOP_MAX)
      ) u_q (
          .clk    (clk),
          .rst    (rst),
          .s_valid(push[s]),
          .s_ready(fq_ready[s]),
          .s_data ({mg_data, s_tag, s_last, s_err}),
          .m_valid(fq_valid[s]),
          .m_ready(fq_pop[s]),
          .m_data (rd_q[s]),
          .count  (rd_cnt[s])
      );
    end
    for (s = 0; s < 2; s = s + 1) begin : g_gq
      omr_ram_fifo #(
          .WIDTH        (G_W),
          .DEPTH        (8),
          .RAM_HOLD     (0),
          .SYNC_TIMING  (1),
          .FLOP_MAX_BITS(FIFO_FLOP_MAX)
      ) u_q (
          .clk    (clk),
          .rst    (rst),
          .s_valid(push[3+s]),
          .s_ready(fq_ready[3+s]),
          .s_data ({mg_data, mg_keep, s_last, s_err, s_tag[`OMR_TXH_W-1:0]}),
          .m_valid(fq_valid[3+s]),
          .m_ready(fq_pop[3+s]),
          .m_data (g_q[s]),
          .count  (g_cnt[s])
      );
    end
  endgenerate

  // The drain's credits guarantee space (checked by the bound checker); the read-stream
  // FIFOs do not carry keep, since those beats are packed from lane 0 and zero past the end.
  // verilator lint_off UNUSEDSIGNAL
  wire unused_out = (|fq_ready) | (|rd_cnt[0]) | (|rd_cnt[1]) | (|rd_cnt[2]) | (|g_cnt[0]) |
      (|g_cnt[1]);
  // verilator lint_on UNUSEDSIGNAL

  assign fq_pop[0] = fq_valid[0] && m_desc_rdr_ready;
  assign fq_pop[1] = fq_valid[1] && m_ctx_rdr_ready;
  assign fq_pop[2] = fq_valid[2] && m_ktu_rdr_ready;
  assign fq_pop[3] = fq_valid[3] && m_greq_data_ready;
  assign fq_pop[4] = fq_valid[4] && m_grsp_data_ready;
  assign out_pop = fq_pop;

  assign m_desc_rdr_valid = fq_valid[0];
  assign {m_desc_rdr_data, m_desc_rdr_tag, m_desc_rdr_last, m_desc_rdr_err} = rd_q[0];
  assign m_ctx_rdr_valid = fq_valid[1];
  assign {m_ctx_rdr_data, m_ctx_rdr_tag, m_ctx_rdr_last, m_ctx_rdr_err} = rd_q[1];
  assign m_ktu_rdr_valid = fq_valid[2];
  assign {m_ktu_rdr_data, m_ktu_rdr_tag, m_ktu_rdr_last, m_ktu_rdr_err} = rd_q[2];
  assign m_greq_data_valid = fq_valid[3];
  assign {m_greq_data_data, m_greq_data_keep, m_greq_data_last, m_greq_data_err,
          m_greq_data_hdl} = g_q[0];
  assign m_grsp_data_valid = fq_valid[4];
  assign {m_grsp_data_data, m_grsp_data_keep, m_grsp_data_last, m_grsp_data_err,
          m_grsp_data_hdl} = g_q[1];

  // Next head of a gather stream: a beat written into its empty FIFO is on the client port in
  // the next cycle (the FIFO has no pass-through), so the TX frame builder can choose that
  // beat's frame one cycle ahead.
  assign m_greq_nxt_valid = push[3] && (g_cnt[0] == 4'd0);
  assign m_greq_nxt_hdl = s_tag[`OMR_TXH_W-1:0];
  assign m_grsp_nxt_valid = push[4] && (g_cnt[1] == 4'd0);
  assign m_grsp_nxt_hdl = s_tag[`OMR_TXH_W-1:0];

endmodule
