// omr_seg_emit: output queues of the segmenter's packet engine.
// Function: four FIFOs between the engine and its consumers: header descriptors (to the TX
//   frame builder), gather pieces (to the key unit), window records (to requester
//   retransmission) and CQE requests of signaled raw frames (to the segmenter's CQE merge).
//   Each header descriptor leaves with a TX buffer frame handle taken from the TX frame
//   builder's free list (a frame without payload took its credits in the engine; the key unit
//   takes those of a frame with payload at its gather); the handle is queued, and every gather
//   piece of that packet leaves with it (the packets' pieces are in header order). A raw-frame
//   CQE request is queued with its frame's handle and leaves only once the TX frame builder has
//   read that frame's whole payload (s_reqin_done names the frame's handle; frames of different
//   queues may finish in any order).
// Latency: one cycle from a push to the FIFO output; a header waits for a free handle, a
//   gather piece for its packet's header (it may leave in the header's cycle, with the handle
//   the header takes); a raw-frame CQE request waits for its frame's payload read in addition.
// Handshakes: pushes are strobes, allowed only while the matching *_room is high (the
//   registered s_ready of each FIFO); the outputs and the handle supply are valid/ready.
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
    // TX frame builder: free frame handles, and a request frame's payload has been read
    input  wire                  s_hdl_valid,    // a free handle offered
    output wire                  s_hdl_ready,    // taken with a header descriptor
    input  wire [`OMR_TXH_W-1:0] s_hdl,          // the handle
    input  wire                  s_reqin_done,   // pulse, one per request frame
    input  wire [`OMR_TXH_W-1:0] s_reqin_hdl,    // that frame's handle
    // outputs
    output wire                  m_reqhd_valid,  // header descriptor
    input  wire                  m_reqhd_ready,
    output wire [ `OMR_HD_W-1:0] m_reqhd_data,
    output wire [`OMR_TXH_W-1:0] m_reqhd_hdl,    // its frame handle
    output wire                  m_gat_valid,    // gather piece
    input  wire                  m_gat_ready,
    output wire [     GAT_W-1:0] m_gat_word,
    output wire [`OMR_TXH_W-1:0] m_gat_hdl,      // its packet's frame handle
    output wire                  m_wrec_valid,   // window record
    input  wire                  m_wrec_ready,
    output wire [    WREC_W-1:0] m_wrec_word,
    output wire                  m_rcqe_valid,   // raw-frame CQE request
    input  wire                  m_rcqe_ready,
    output wire [`OMR_CQR_W-1:0] m_rcqe_data
);

  localparam RCQ_DEPTH = 4;
  localparam AF_DEPTH = 4;
  // Bit 0 of a gather piece word is its packet's last flag (the engine's word layout).
  localparam G_LAST = 0;

  generate
    if (GAT_W < 2 || WREC_W < 1) begin : g_bad_w
      $error("omr_seg_emit: GAT_W must be at least 2 and WREC_W at least 1");
    end
  endgenerate

  // ------------------------------------------------------------------------------------------
  // Header descriptors: each leaves with a free handle, which is queued for its gather pieces.
  // A header that starts a signaled raw frame carries a mark for its CQE request.
  // ------------------------------------------------------------------------------------------
  wire                  hdq_valid;
  wire                  hdq_rcqe;
  wire                  hd_go;
  wire                  af_room;
  wire                  af_valid;
  wire                  af_byp;
  wire [`OMR_TXH_W-1:0] af_hdl;
  wire                  gq_valid;
  wire                  gat_go;

  // The FIFO occupancy counts are not needed: their registered s_ready is the room check.
  /* verilator lint_off PINCONNECTEMPTY */
  omr_sync_fifo #(
      .WIDTH(`OMR_HD_W + 1),
      .DEPTH(2)
  ) u_hd_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(hd_push),
      .s_ready(hd_room),
      .s_data ({rcqe_push, hd_word}),
      .m_valid(hdq_valid),
      .m_ready(hd_go),
      .m_data ({hdq_rcqe, m_reqhd_data}),
      .count  ()
  );

  assign m_reqhd_valid = hdq_valid && s_hdl_valid && af_room;
  assign hd_go         = m_reqhd_valid && m_reqhd_ready;
  assign s_hdl_ready   = hd_go;
  assign m_reqhd_hdl   = s_hdl;

  omr_sync_fifo #(
      .WIDTH(`OMR_TXH_W),
      .DEPTH(AF_DEPTH)
  ) u_af_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(hd_go && !(af_byp && gat_go && m_gat_word[G_LAST])),
      .s_ready(af_room),
      .s_data (s_hdl),
      .m_valid(af_valid),
      .m_ready(gat_go && m_gat_word[G_LAST] && af_valid),
      .m_data (af_hdl),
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
      .m_valid(gq_valid),
      .m_ready(gat_go),
      .m_data (m_gat_word),
      .count  ()
  );

  // A gather piece leaves once its packet's header has its handle. With no handle queued, the
  // head piece belongs to the header now leaving (pieces follow header order and every earlier
  // packet's pieces have left), so it may leave in that cycle with the header's handle; a
  // packet whose last piece leaves so does not queue its handle.
  assign af_byp      = !af_valid && hd_go;
  assign m_gat_valid = gq_valid && (af_valid || hd_go);
  assign gat_go      = m_gat_valid && m_gat_ready;
  assign m_gat_hdl   = af_valid ? af_hdl : s_hdl;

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
  /* verilator lint_on PINCONNECTEMPTY */

  // ------------------------------------------------------------------------------------------
  // Raw-frame CQE requests: held until the TX frame builder has read the frame, so firmware
  // cannot reuse the frame's buffer before the gather read it. Entries in request order, each
  // with its frame's handle (written when the frame's header leaves, in the same order) and a
  // done flag (set by the payload-read pulse naming that handle). A handle is in use from its
  // header until the frame's credits return, which is after the pulse, so a pulse matches only
  // the entry of its own frame.
  // ------------------------------------------------------------------------------------------
  localparam RP_W = $clog2(RCQ_DEPTH);
  reg     [`OMR_CQR_W-1:0] rcq_cqr_mem                  [0:RCQ_DEPTH-1];
  reg     [`OMR_TXH_W-1:0] rcq_hdl_mem                  [0:RCQ_DEPTH-1];
  reg     [ RCQ_DEPTH-1:0] rcq_hv_reg;
  reg     [ RCQ_DEPTH-1:0] rcq_done_reg;
  reg     [      RP_W-1:0] rcq_wr_reg;
  reg     [      RP_W-1:0] rcq_rd_reg;
  reg     [      RP_W-1:0] rcq_hs_reg;
  reg     [        RP_W:0] rcq_cnt_reg;
  wire                     rcq_pop;
  wire                     rcq_hset = hd_go && hdq_rcqe;
  integer                  k;

  assign rcqe_room    = (rcq_cnt_reg != RCQ_DEPTH[RP_W:0]);
  assign m_rcqe_valid = (rcq_cnt_reg != {(RP_W + 1) {1'b0}}) && rcq_done_reg[rcq_rd_reg];
  assign m_rcqe_data  = rcq_cqr_mem[rcq_rd_reg];
  assign rcq_pop      = m_rcqe_valid && m_rcqe_ready;

  always @(posedge clk) begin
    if (rcqe_push) begin
      rcq_cqr_mem[rcq_wr_reg] <= rcqe_word;
    end
    if (rcq_hset) begin
      rcq_hdl_mem[rcq_hs_reg] <= s_hdl;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      rcq_wr_reg  <= {RP_W{1'b0}};
      rcq_rd_reg  <= {RP_W{1'b0}};
      rcq_hs_reg  <= {RP_W{1'b0}};
      rcq_cnt_reg <= {(RP_W + 1) {1'b0}};
    end else begin
      if (rcqe_push) rcq_wr_reg <= rcq_wr_reg + 1'b1;
      if (rcq_pop) rcq_rd_reg <= rcq_rd_reg + 1'b1;
      if (rcq_hset) rcq_hs_reg <= rcq_hs_reg + 1'b1;
      rcq_cnt_reg <= rcq_cnt_reg + {{RP_W{1'b0}}, rcqe_push} - {{RP_W{1'b0}}, rcq_pop};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      rcq_hv_reg   <= {RCQ_DEPTH{1'b0}};
      rcq_done_reg <= {RCQ_DEPTH{1'b0}};
    end else begin
      for (k = 0; k < RCQ_DEPTH; k = k + 1) begin
        if (s_reqin_done && rcq_hv_reg[k] && rcq_hdl_mem[k] == s_reqin_hdl) begin
          rcq_done_reg[k] <= 1'b1;
        end
      end
      if (rcq_hset) rcq_hv_reg[rcq_hs_reg] <= 1'b1;
      if (rcq_pop) begin
        rcq_hv_reg[rcq_rd_reg]   <= 1'b0;
        rcq_done_reg[rcq_rd_reg] <= 1'b0;
      end
    end
  end

endmodule
