// omr_dma_split: splits a DMA request into AXI bursts at every 1 KB address boundary.
// Function: a request (addr, len, side) becomes bursts of at most 1 KB, each inside one 1 KB
//   aligned window, so no burst crosses 4 KB. Per burst: start address, byte count, beat count
//   on the bus (counted from the bus-aligned address), first and last flags, the side data.
//   A zero-length request gives one burst of zero bytes and zero beats (ZERO_BURST = 1) or is
//   consumed with no burst (ZERO_BURST = 0).
// Latency: the first burst is at m_ two cycles after the request transfer (request register,
//   then a two-entry output FIFO); one burst per cycle after that.
// Handshakes: s_valid/s_ready (s_ready from registers only), m_valid/m_ready (registered).
//   The next request is taken in the cycle the current one's last burst enters the FIFO.
`include "omr_defs.vh"

module omr_dma_split #(
    parameter DATA_W     = 512,
    parameter SIDE_W     = 8,
    parameter ZERO_BURST = 0
) (
    input  wire                         clk,      // clock
    input  wire                         rst,      // synchronous reset, active high
    // request
    input  wire                         s_valid,  // request offered
    output wire                         s_ready,  // request taken
    input  wire [                 47:0] s_addr,   // first byte address
    input  wire [                 12:0] s_len,    // length in bytes, 0 to 4096
    input  wire [           SIDE_W-1:0] s_side,   // side data copied to every burst
    // bursts
    output wire                         m_valid,  // burst offered
    input  wire                         m_ready,  // burst taken
    output wire [                 47:0] m_addr,   // burst first byte address
    output wire [                 10:0] m_bytes,  // burst bytes, 0 to 1024
    output wire [$clog2(8192/DATA_W):0] m_beats,  // bus beats of the burst
    output wire                         m_first,  // first burst of the request
    output wire                         m_last,   // last burst of the request
    output wire [           SIDE_W-1:0] m_side    // side data of the request
);

  localparam KEEP_W = DATA_W / 8;
  localparam LANE_W = $clog2(KEEP_W);
  localparam WIN_BYTES = `OMR_AXI_MAX_BURST_BYTES;
  localparam WIN_W = $clog2(WIN_BYTES);
  localparam MAX_BEATS = WIN_BYTES / KEEP_W;
  localparam BEATS_W = $clog2(MAX_BEATS) + 1;
  localparam SUM_W = 14;
  localparam OUT_W = 48 + 11 + BEATS_W + 2 + SIDE_W;

  generate
    if (KEEP_W < 16 || KEEP_W > 128 || (KEEP_W & (KEEP_W - 1)) != 0) begin : g_bad_data_w
      $error("omr_dma_split: DATA_W must be 128, 256, 512 or 1024");
    end
    if (SIDE_W < 1) begin : g_bad_side_w
      $error("omr_dma_split: SIDE_W must be at least 1");
    end
    if (ZERO_BURST != 0 && ZERO_BURST != 1) begin : g_bad_zero
      $error("omr_dma_split: ZERO_BURST must be 0 or 1");
    end
  endgenerate

  reg                act_reg;
  reg                act_next;
  reg  [       47:0] addr_reg;
  reg  [       47:0] addr_next;
  reg  [       12:0] rem_reg;
  reg  [       12:0] rem_next;
  reg                first_reg;
  reg                first_next;
  reg  [ SIDE_W-1:0] side_reg;

  wire [  SUM_W-1:0] sum;
  wire               is_last;
  wire [       10:0] to_bound;
  wire [       10:0] bytes;
  // Only the bits above the lane index of the rounded-up sum form the beat count.
  // verilator lint_off UNUSEDSIGNAL
  wire [       10:0] beats_sum;
  // verilator lint_on UNUSEDSIGNAL
  wire [BEATS_W-1:0] beats_last;
  wire [BEATS_W-1:0] beats_full;
  wire [BEATS_W-1:0] beats;
  wire [       47:0] next_win;
  wire               accept;
  wire               load;
  wire               fifo_ready;
  wire [  OUT_W-1:0] fifo_in;
  wire [  OUT_W-1:0] fifo_out;
  wire [        1:0] fifo_count;

  // Burst arithmetic from the registers only. The burst ends at the 1 KB boundary unless the
  // request ends first; rem + addr[9:0] <= 1024 decides which, so no subtract precedes the
  // compare. A full-window burst ends on a beat boundary, so its beat count is the number of
  // beats left in the window.
  assign sum = {1'b0, rem_reg} + {{(SUM_W - WIN_W) {1'b0}}, addr_reg[WIN_W-1:0]};
  assign is_last = (sum <= WIN_BYTES[SUM_W-1:0]);
  assign to_bound = WIN_BYTES[10:0] - {1'b0, addr_reg[WIN_W-1:0]};
  assign bytes = is_last ? rem_reg[10:0] : to_bound;
  // Used only for the last burst, whose rem is at most 1024: 11 bits hold the sum.
  assign beats_sum  = rem_reg[10:0] + {{(11 - LANE_W) {1'b0}}, addr_reg[LANE_W-1:0]} +
      KEEP_W[10:0] - 1'b1;
  assign beats_last = (rem_reg == 13'd0) ? {BEATS_W{1'b0}} : beats_sum[LANE_W+:BEATS_W];
  assign beats_full = MAX_BEATS[BEATS_W-1:0] -
      {{(BEATS_W - (WIN_W - LANE_W)) {1'b0}}, addr_reg[WIN_W-1:LANE_W]};
  assign beats = is_last ? beats_last : beats_full;
  assign next_win = {addr_reg[47:WIN_W] + 1'b1, {WIN_W{1'b0}}};

  assign load = act_reg && fifo_ready;
  assign s_ready = !act_reg || (is_last && fifo_ready);
  assign accept = s_valid && s_ready;

  always @* begin
    act_next   = act_reg;
    addr_next  = addr_reg;
    rem_next   = rem_reg;
    first_next = first_reg;
    if (accept) begin
      act_next   = (s_len != 13'd0) || (ZERO_BURST != 0);
      addr_next  = s_addr;
      rem_next   = s_len;
      first_next = 1'b1;
    end else if (load && is_last) begin
      act_next = 1'b0;
    end else if (load) begin
      addr_next  = next_win;
      rem_next   = sum[12:0] - WIN_BYTES[12:0];
      first_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      act_reg <= 1'b0;
    end else begin
      act_reg <= act_next;
    end
  end

  always @(posedge clk) begin
    addr_reg  <= addr_next;
    rem_reg   <= rem_next;
    first_reg <= first_next;
    if (accept) begin
      side_reg <= s_side;
    end
  end

  assign fifo_in = {addr_reg, bytes, beats, first_reg, is_last, side_reg};

  omr_sync_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(2)
  ) u_out (
      .clk    (clk),
      .rst    (rst),
      .s_valid(load),
      .s_ready(fifo_ready),
      .s_data (fifo_in),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (fifo_out),
      .count  (fifo_count)
  );

  assign m_addr  = fifo_out[OUT_W-1-:48];
  assign m_bytes = fifo_out[OUT_W-49-:11];
  assign m_beats = fifo_out[OUT_W-60-:BEATS_W];
  assign m_first = fifo_out[SIDE_W+1];
  assign m_last  = fifo_out[SIDE_W];
  assign m_side  = fifo_out[SIDE_W-1:0];

  // The count is not needed: the FIFO's registered s_ready paces the loads.
  // verilator lint_off UNUSEDSIGNAL
  wire unused_count = |fifo_count;
  // verilator lint_on UNUSEDSIGNAL

endmodule
