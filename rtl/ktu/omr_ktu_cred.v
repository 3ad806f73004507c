// omr_ktu_cred: TX buffer request credits, taken at the gather request stream.
// Function: the counter of the TX frame builder's request-class credits (64-byte blocks, INIT
//   after reset, returned on s_ret). A packet's first piece on the gather request stream
//   carries the blocks its frame takes (s_amt); it passes to m_ only when the counter covers
//   them, and takes them as it is taken, so a packet waiting for a key or page walk holds no
//   credit. A packet without payload is gathered by no DMA read: it carries 0 and its blocks
//   are taken by the segmenter with its header (s_ho_take, HO_BLK blocks), allowed only while
//   m_ho_room is high. m_ho_room keeps HO_BLK plus the largest frame's blocks in the counter,
//   so frames without payload, which wait in the TX frame builder for the earlier frames of
//   their queue, never hold the credits such an earlier frame needs at this gate, and a take
//   of both kinds in one cycle never overdraws the counter.
// Latency: none: a piece that finds its blocks passes in its cycle; avail is registered.
// Handshakes: s_ valid/ready to m_ valid/ready (valid gated on the first piece, combinational
//   from registers only); s_ho_take a strobe only while m_ho_room; s_ret a strobe.
`include "omr_defs.vh"

module omr_ktu_cred #(
    parameter integer INIT    = 384,   // request credits of the TX frame builder
    parameter integer MAX_MTU = 4096,  // largest MTU (sizes the largest frame)
    parameter integer AMT_W   = 8,     // width of a packet's block count
    parameter integer CR_W    = 16     // counter width
) (
    input  wire             clk,          // clock
    input  wire             rst,          // synchronous reset, active high
    // gather request stream, from the result reorder buffer to the DMA engine
    input  wire             s_valid,      // piece
    output wire             s_ready,      // taken
    input  wire             s_first,      // first piece of its packet
    input  wire [AMT_W-1:0] s_amt,        // blocks of its packet (on the first piece)
    output wire             m_valid,      // piece, its blocks taken
    input  wire             m_ready,      // taken
    // frames without payload (segmenter)
    input  wire             s_ho_take,    // a frame without payload took HO_BLK blocks
    output wire             m_ho_room,    // such a take is allowed
    // credits returned by the TX frame builder
    input  wire             s_ret_valid,  // strobe
    input  wire [      9:0] s_ret_amt,    // blocks
    // observation (bound checker)
    output wire [ CR_W-1:0] avail         // blocks available
);

  localparam integer FRAME_OVH = `OMR_HDRS_LEN + `OMR_VLAN_LEN + `OMR_CRC_LEN;
  // A frame takes ceil((FRAME_OVH + length) / 64) blocks (TX frame builder chapter, Credits):
  // a frame without payload HO_BLK, the largest frame (a raw frame of MAX_MTU + FRAME_OVH
  // bytes) MAX_BLK.
  localparam integer HO_BLK = (FRAME_OVH + `OMR_BLK_BYTES - 1) / `OMR_BLK_BYTES;
  localparam integer MAX_BLK = (2 * FRAME_OVH + MAX_MTU + `OMR_BLK_BYTES - 1) / `OMR_BLK_BYTES;
  localparam integer HO_ROOM = MAX_BLK + HO_BLK;

  generate
    if (INIT < HO_ROOM || (INIT >> CR_W) != 0) begin : g_bad_init
      $error("omr_ktu_cred: INIT must hold the largest frame plus a frame without payload");
    end
    if ((MAX_BLK >> AMT_W) != 0) begin : g_bad_amt
      $error("omr_ktu_cred: AMT_W too narrow for the largest frame");
    end
    if (CR_W < 10 || CR_W > 32) begin : g_bad_cr_w
      $error("omr_ktu_cred: CR_W must be 10 to 32");
    end
  endgenerate

  wire [CR_W-1:0] amt = {{(CR_W - AMT_W) {1'b0}}, s_amt};
  // The first piece waits until the counter covers its packet; later pieces follow it.
  wire covered = !s_first || (avail >= amt);
  wire take_gat = s_valid && covered && m_ready && s_first;
  wire [CR_W-1:0] take_amt = (take_gat ? amt : {CR_W{1'b0}}) +
      (s_ho_take ? HO_BLK[CR_W-1:0] : {CR_W{1'b0}});

  assign m_valid   = s_valid && covered;
  assign s_ready   = m_ready && covered;
  assign m_ho_room = (avail >= HO_ROOM[CR_W-1:0]);

  omr_credit_cnt #(
      .WIDTH(CR_W),
      .INIT (INIT)
  ) u_cnt (
      .clk     (clk),
      .rst     (rst),
      .take    (take_gat || s_ho_take),
      .take_amt(take_amt),
      .give    (s_ret_valid),
      .give_amt({{(CR_W - 10) {1'b0}}, s_ret_amt}),
      .avail   (avail)
  );

endmodule
