// omr_ram_1r1w: synchronous one-read one-write RAM wrapper.
// Function: DEPTH words of WIDTH bits in LANES write lanes. Per cycle one write (wr_en, lanes
//   selected by wr_mask) and one read (rd_en) at independent addresses.
// Latency: rd_data carries the word one cycle after rd_en and, with HOLD = 1, holds until the
//   next read; with HOLD = 0 it is defined only in the cycle after rd_en (the macro tiling then
//   has no hold register, and the flop model drives X in the other cycles). A read of the
//   address written in the same cycle returns the old data; a read in the cycle after the write
//   returns the new data. Content after reset is undefined.
// Handshakes: none; every access is accepted.
// Implementation: a behavioural register array by default. With OMR_ASAP7 defined, arrays above
//   FLOP_MAX_BITS bits are tiled from the ASAP7 register-file macros by omr_rf_asap7, in rows
//   of at most 128 words (the row chosen by the high address bits) and columns of at most 64
//   bits, so the size is not limited; smaller arrays stay as flops.
module omr_ram_1r1w #(
    parameter WIDTH         = 32,
    parameter DEPTH         = 64,
    parameter LANES         = 1,
    parameter FLOP_MAX_BITS = 1024,
    parameter HOLD          = 1
) (
    input  wire                     clk,      // clock
    input  wire                     wr_en,    // write enable
    input  wire [        LANES-1:0] wr_mask,  // per-lane write enable (with wr_en)
    input  wire [$clog2(DEPTH)-1:0] wr_addr,  // write address, below DEPTH
    input  wire [        WIDTH-1:0] wr_data,  // write data
    input  wire                     rd_en,    // read enable
    input  wire [$clog2(DEPTH)-1:0] rd_addr,  // read address, below DEPTH
    output wire [        WIDTH-1:0] rd_data   // read data, one cycle after rd_en
);

  localparam LANE_W = WIDTH / LANES;

  generate
    if (WIDTH < 1) begin : g_bad_width
      $error("omr_ram_1r1w: WIDTH must be at least 1");
    end
    if (DEPTH < 2) begin : g_bad_depth
      $error("omr_ram_1r1w: DEPTH must be at least 2");
    end
    if (LANES < 1 || LANE_W * LANES != WIDTH) begin : g_bad_lanes
      $error("omr_ram_1r1w: LANES must be at least 1 and divide WIDTH");
    end
    if (FLOP_MAX_BITS < 0) begin : g_bad_flop_max
      $error("omr_ram_1r1w: FLOP_MAX_BITS must not be negative");
    end
    if (HOLD != 0 && HOLD != 1) begin : g_bad_hold
      $error("omr_ram_1r1w: HOLD must be 0 or 1");
    end
  endgenerate

`ifdef OMR_ASAP7
  localparam USE_MACRO = (WIDTH * DEPTH > FLOP_MAX_BITS) ? 1 : 0;
`else
  localparam USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO == 0) begin : g_flop
      reg [WIDTH-1:0] mem_reg     [0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;
      genvar lane;
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        always @(posedge clk) begin
          if (wr_en && wr_mask[lane]) begin
            mem_reg[wr_addr][lane*LANE_W+:LANE_W] <= wr_data[lane*LANE_W+:LANE_W];
          end
        end
      end
      // Non-blocking assignment: a same-cycle read of the written address sees the old word.
      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_reg <= mem_reg[rd_addr];
        end
      end
      if (HOLD != 0) begin : g_hold
        assign rd_data = rd_data_reg;
      end else begin : g_no_hold
        // Only the cycle after a read is defined; X elsewhere shows a caller that relies on it.
        reg rd_fresh_reg;
        always @(posedge clk) begin
          rd_fresh_reg <= rd_en;
        end
        assign rd_data = rd_fresh_reg ? rd_data_reg : {WIDTH{1'bx}};
      end
    end
`ifdef OMR_ASAP7
    if (USE_MACRO != 0) begin : g_macro
      omr_rf_asap7 #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH),
          .LANES(LANES),
          .HOLD (HOLD)
      ) u_asap7 (
          .wr_clk (clk),
          .rd_clk (clk),
          .wr_en  (wr_en),
          .wr_mask(wr_mask),
          .wr_addr(wr_addr),
          .wr_data(wr_data),
          .rd_en  (rd_en),
          .rd_addr(rd_addr),
          .rd_data(rd_data)
      );
    end
`endif
  endgenerate

endmodule
