// omr_rxp_free: RX buffer frame release.
// Function: queues frame handles to free from four sources (DMA engine after placement,
//   responder and requester retransmission for frames consumed without placement, and the
//   verdict's drops), picks them round-robin and walks each frame's block chain, returning
//   one block per cycle to the free list. Each queue holds one entry per frame handle, so no
//   source ever finds it full: a frame is freed once.
// Latency: a handle reaches the walker 2 to 4 cycles after it is queued (FIFO latency); then
//   one block per cycle, back to back across frames.
// Handshakes: the four inputs are strobes without ready; m_free_* drives the free list's free
//   port (one index per cycle); m_inv_* tells the read port which frame is being freed.
`include "omr_defs.vh"

module omr_rxp_free #(
    parameter RXH_W = 8  // frame handle width
) (
    input  wire               clk,           // core clock
    input  wire               rst,           // synchronous reset, active high
    // frames to free: 0 DMA engine, 1 responder, 2 requester retransmission, 3 verdict drop
    input  wire [        3:0] s_valid,       // handle offered (no ready)
    input  wire [4*RXH_W-1:0] s_handle,      // handles, source i at [i*RXH_W +: RXH_W]
    // link table writes (from the buffer writer)
    input  wire               s_lk_valid,    // link write
    input  wire [  RXH_W-1:0] s_lk_addr,     // block
    input  wire [    RXH_W:0] s_lk_data,     // {last, next}
    // blocks back to the free list
    output wire               m_free_valid,  // free a block
    output wire [  RXH_W-1:0] m_free_idx,    // the block
    // frame being freed
    output wire               m_inv_valid,   // a frame's walk starts (pulse)
    output wire [  RXH_W-1:0] m_inv_handle   // its handle
);

  localparam NBLK = 1 << RXH_W;
  localparam CNT_W = $clog2(NBLK + 1);

  // ------------------------------------------------------------------------------------------
  // Source queues and round-robin choice.
  // ------------------------------------------------------------------------------------------
  wire [        3:0] q_valid;
  wire [        3:0] q_ready;
  wire [4*RXH_W-1:0] q_data;
  wire [        3:0] q_s_ready;
  wire [4*CNT_W-1:0] q_count;
  wire [        3:0] grant;
  wire [        1:0] grant_idx;
  wire               take;

  genvar q;
  generate
    for (q = 0; q < 4; q = q + 1) begin : g_q
      omr_ram_fifo #(
          .WIDTH(RXH_W),
          .DEPTH(NBLK)
      ) u_fifo (
          .clk    (clk),
          .rst    (rst),
          .s_valid(s_valid[q]),
          .s_ready(q_s_ready[q]),
          .s_data (s_handle[q*RXH_W+:RXH_W]),
          .m_valid(q_valid[q]),
          .m_ready(q_ready[q]),
          .m_data (q_data[q*RXH_W+:RXH_W]),
          .count  (q_count[q*CNT_W+:CNT_W])
      );
    end
  endgenerate

  omr_rr_arb #(
      .N(4)
  ) u_arb (
      .clk      (clk),
      .rst      (rst),
      .req      (q_valid),
      .grant    (grant),
      .grant_idx(grant_idx),
      .accept   (take)
  );

  assign q_ready = grant & {4{take}};

  // ------------------------------------------------------------------------------------------
  // Chain walk: free the block, read its link; the link arrives next cycle and either ends
  // the frame (the next handle may start in the same cycle) or names the next block.
  // ------------------------------------------------------------------------------------------
  reg              active_reg;
  reg              active_next;
  wire [  RXH_W:0] lk_rd_data;
  wire             walk_end;
  wire             walk_next;
  wire [RXH_W-1:0] head;
  reg              rd_en;
  reg  [RXH_W-1:0] rd_addr;

  assign head      = q_data[grant_idx*RXH_W+:RXH_W];
  assign walk_end  = active_reg && lk_rd_data[RXH_W];
  assign walk_next = active_reg && !lk_rd_data[RXH_W];
  assign take      = (grant != 4'd0) && (!active_reg || walk_end);

  always @* begin
    rd_en   = 1'b0;
    rd_addr = head;
    if (walk_next) begin
      rd_en   = 1'b1;
      rd_addr = lk_rd_data[RXH_W-1:0];
    end else if (take) begin
      rd_en = 1'b1;
    end
  end

  always @* begin
    active_next = active_reg;
    if (take) begin
      active_next = 1'b1;
    end else if (walk_end) begin
      active_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      active_reg <= 1'b0;
    end else begin
      active_reg <= active_next;
    end
  end

  omr_ram_1r1w #(
      .WIDTH(RXH_W + 1),
      .DEPTH(NBLK),
      .LANES(1)
  ) u_link (
      .clk    (clk),
      .wr_en  (s_lk_valid),
      .wr_mask(1'b1),
      .wr_addr(s_lk_addr),
      .wr_data(s_lk_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(lk_rd_data)
  );

  assign m_free_valid = rd_en;
  assign m_free_idx   = rd_addr;
  assign m_inv_valid  = take;
  assign m_inv_handle = head;

  /* verilator lint_off UNUSEDSIGNAL */
  // One entry per handle: the queues cannot fill (the bound checker asserts it).
  wire unused_q;
  assign unused_q = &{1'b0, q_s_ready, q_count};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
