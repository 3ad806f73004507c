// omr_seg_emit: output queues of the segmenter's packet engine.
// Function: four FIFOs between the engine and its consumers: header descriptors (to the TX
//   frame builder), gather pieces (to the key unit), window records (to requester
//   retransmission) and CQE requests of signaled raw frames (to the segmenter's CQE merge).
//   A raw-frame CQE request is queued with its frame's number (request frames are numbered as
//   their header descriptors enter) and leaves only once the TX frame builder has read that
//   frame's whole payload (s_reqin_done pulses once per request frame, in header order).
// Latency: one cycle from a push to the FIFO output; a raw-frame CQE request waits for its
//   frame's payload read in addition.
// Handshakes: pushes are strobes, allowed only while the matching *_room is high (the
//   registered s_ready of each FIFO); the outputs are valid/ready.
`include "omr_defs.vh"
module omr_seg_emit #(
    parameter GAT_W  = 128,  // gather piece word
    parameter WREC_W = 256   // window record word
) (
    input  wire                  clk,            // clock
    input  wire                  rst,            // synchronous reset
    // pushes from the engine
    input  wire                  hd_push,        // header descriptor (a request frame)
    input  wire [ `OMR_HD_W-1:0] hd_word,
    output wire                  hd_room,
    input  wire                  gat_push,       // gather piece
    input  wire [     GAT_W-1:0] gat_word,
    output wire                  gat_room,
    input  wire                  wrec_push,      // window record
    input  wire [    WREC_W-1:0] wrec_word,
    output wire                  wrec_room,
    input  wire                  rcqe_push,      // raw-frame CQE request, with hd_push
    input  wire [`OMR_CQR_W-1:0] rcqe_word,
    output wire                  rcqe_room,
    // TX frame builder: a request frame's payload has been read
    input  wire                  s_reqin_done,   // pulse, one per request frame in order
    // outputs
    output wire                  m_reqhd_valid,  // header descriptor
    input  wire                  m_reqhd_ready,
    output wire [ `OMR_HD_W-1:0] m_reqhd_data,
    output wire                  m_gat_valid,    // gather piece
    input  wire                  m_gat_ready,
    output wire [     GAT_W-1:0] m_gat_word,
    output wire                  m_wrec_valid,   // window record
    input  wire                  m_wrec_ready,
    output wire [    WREC_W-1:0] m_wrec_word,
    output wire                  m_rcqe_valid,   // raw-frame CQE request
    input  wire                  m_rcqe_ready,
    output wire [`OMR_CQR_W-1:0] m_rcqe_data
);

  // Request frames are numbered modulo 2^FSEQ_W; fewer than 2^(FSEQ_W-1) are ever between
  // their header descriptor and the end of their payload in the TX frame builder (each holds
  // at least two of its at most 1,023 request credits).
  localparam FSEQ_W = 10;
  localparam RCQ_DEPTH = 4;

  generate
    if (GAT_W < 1 || WREC_W < 1) begin : g_bad_w
      $error("omr_seg_emit: GAT_W and WREC_W must be at least 1");
    end
  endgenerate

  // The FIFO occupancy counts are not needed: their registered s_ready is the room check.
  /* verilator lint_off PINCONNECTEMPTY */
  omr_sync_fifo #(
      .WIDTH(`OMR_HD_W),
      .DEPTH(2)
  ) u_hd_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(hd_push),
      .s_ready(hd_room),
      .s_data (hd_word),
      .m_valid(m_reqhd_valid),
      .m_ready(m_reqhd_ready),
      .m_data (m_reqhd_data),
      .count  ()
  );

  omr_sync_fifo #(
      .WIDTH(GAT_W),
      .DEPTH(4)
  ) u_gat_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(gat_push),
      .s_ready(gat_room),
      .s_data (gat_word),
      .m_valid(m_gat_valid),
      .m_ready(m_gat_ready),
      .m_data (m_gat_word),
      .count  ()
  );

  omr_sync_fifo #(
      .WIDTH(WREC_W),
      .DEPTH(2)
  ) u_wrec_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(wrec_push),
      .s_ready(wrec_room),
      .s_data (wrec_word),
      .m_valid(m_wrec_valid),
      .m_ready(m_wrec_ready),
      .m_data (m_wrec_word),
      .count  ()
  );

  // ------------------------------------------------------------------------------------------
  // Raw-frame CQE requests: held until the TX frame builder has read the frame, so firmware
  // cannot reuse the frame's buffer before the gather read it.
  // ------------------------------------------------------------------------------------------
  reg  [FSEQ_W-1:0] fseq_reg;
  reg  [FSEQ_W-1:0] fdone_reg;
  wire [FSEQ_W-1:0] fseq_inc;
  wire [FSEQ_W-1:0] rcq_tag;
  wire [FSEQ_W-1:0] rcq_wait;
  wire              rcq_valid;
  wire              rcq_free;

  assign fseq_inc = fseq_reg + 1'b1;

  always @(posedge clk) begin
    if (rst) begin
      fseq_reg <= {FSEQ_W{1'b0}};
    end else if (hd_push) begin
      fseq_reg <= fseq_inc;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      fdone_reg <= {FSEQ_W{1'b0}};
    end else if (s_reqin_done) begin
      fdone_reg <= fdone_reg + 1'b1;
    end
  end

  omr_sync_fifo #(
      .WIDTH(FSEQ_W + `OMR_CQR_W),
      .DEPTH(RCQ_DEPTH)
  ) u_rcqe_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(rcqe_push),
      .s_ready(rcqe_room),
      .s_data ({fseq_inc, rcqe_word}),
      .m_valid(rcq_valid),
      .m_ready(m_rcqe_ready && rcq_free),
      .m_data ({rcq_tag, m_rcqe_data}),
      .count  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The head's frame has been read once the done count reached its number (serial compare).
  assign rcq_wait     = fdone_reg - rcq_tag;
  assign rcq_free     = !rcq_wait[FSEQ_W-1];
  assign m_rcqe_valid = rcq_valid && rcq_free;

endmodule
