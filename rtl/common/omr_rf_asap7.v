// omr_rf_asap7: ASAP7 fakeregfile tiling behind omr_ram_1r1w and omr_ram_2clk (OMR_ASAP7 only).
// Function: a one-read one-write RAM with a write clock and a read clock (omr_ram_1r1w ties
//   both to its clock), tiled from one register-file shape of the asap7 platform (fakeregfile
//   32x46, 64x64 or 128x64, all 1R1W, separate write and read clocks), the one with the least
//   macro area for WIDTH x DEPTH (area per macro from the platform's Liberty files,
//   typed in below). The word is split into columns of the macro width (at most 64 bits), and
//   deep arrays stack rows of the macro depth (at most 128 words), the row chosen by the high
//   address bits. The macros have a per-bit write mask, so lanes need no columns of their own:
//   the lane mask is expanded to bits. Only the addressed row is read or written.
// Latency: one rd_clk cycle. With HOLD = 1 a hold register on rd_clk keeps rd_data stable from
//   the cycle after a read to the next read, as the macros do not promise to hold their output;
//   with HOLD = 0 rd_data is the macros' output, defined only in the cycle after a read. With
//   one clock, a read of the word written in the same cycle returns the old word (the behaviour the
//   simulation models in dv/models/asap7 give the macros; the platform has no model of its own).
// Handshakes: none.
`ifdef OMR_ASAP7
module omr_rf_asap7 #(
    parameter WIDTH = 64,
    parameter DEPTH = 128,
    parameter LANES = 1,
    parameter HOLD  = 1
) (
    input  wire                     wr_clk,   // write clock
    input  wire                     rd_clk,   // read clock
    input  wire                     wr_en,    // write enable
    input  wire [        LANES-1:0] wr_mask,  // per-lane write enable
    input  wire [$clog2(DEPTH)-1:0] wr_addr,  // write address
    input  wire [        WIDTH-1:0] wr_data,  // write data
    input  wire                     rd_en,    // read enable
    input  wire [$clog2(DEPTH)-1:0] rd_addr,  // read address
    output wire [        WIDTH-1:0] rd_data   // read data
);

  localparam LANE_W = WIDTH / LANES;
  localparam ADDR_W = $clog2(DEPTH);

  localparam MACRO_OVERHEAD = 300;
  localparam NUM_SHAPES = 3;

  // Register-file shapes: words, bits per word, area in 0.001 um2 (Liberty area attribute).
  function integer shape_depth;
    input integer m;
    begin
      case (m)
        0: shape_depth = 32;  // fakeregfile_32x46
        1: shape_depth = 64;  // fakeregfile_64x64
        default: shape_depth = 128;  // fakeregfile_128x64
      endcase
    end
  endfunction

  function integer shape_width;
    input integer m;
    begin
      case (m)
        0: shape_width = 46;  // fakeregfile_32x46
        1: shape_width = 64;  // fakeregfile_64x64
        default: shape_width = 64;  // fakeregfile_128x64
      endcase
    end
  endfunction

  function integer shape_area;
    input integer m;
    begin
      case (m)
        0: shape_area = 82413;  // fakeregfile_32x46
        1: shape_area = 229324;  // fakeregfile_64x64
        default: shape_area = 275188;  // fakeregfile_128x64
      endcase
    end
  endfunction

  // Cost of the array built from shape m, in um2: macros times the macro area plus
  // MACRO_OVERHEAD for its placement halo and routing.
  function integer array_cost;
    input integer m;
    begin
      array_cost = ((DEPTH + shape_depth(m) - 1) / shape_depth(m)) *
          ((WIDTH + shape_width(m) - 1) / shape_width(m)) * (shape_area(m) / 1000 + MACRO_OVERHEAD);
    end
  endfunction

  function integer best_shape;
    input integer unused;
    integer m;
    begin
      best_shape = 0;
      for (m = 1; m < NUM_SHAPES; m = m + 1) begin
        if (array_cost(m) < array_cost(best_shape)) begin
          best_shape = m;
        end
      end
    end
  endfunction

  generate
    if (WIDTH < 1 || DEPTH < 2 || LANES < 1 || LANE_W * LANES != WIDTH) begin : g_bad_geom
      $error("omr_rf_asap7: WIDTH >= 1, DEPTH >= 2 and LANES dividing WIDTH are required");
    end
  endgenerate

  localparam MACRO = best_shape(0);
  localparam MACRO_D = shape_depth(MACRO);
  localparam MACRO_W = shape_width(MACRO);
  localparam MACRO_AW = $clog2(MACRO_D);
  localparam ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
  localparam COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam PAD_W = COLS * MACRO_W;

  wire [   ROW_W-1:0] wr_row;
  wire [   ROW_W-1:0] rd_row;
  wire [MACRO_AW-1:0] wr_maddr;
  wire [MACRO_AW-1:0] rd_maddr;

  generate
    if (ROWS > 1) begin : g_rows
      assign wr_row   = wr_addr[ADDR_W-1:MACRO_AW];
      assign rd_row   = rd_addr[ADDR_W-1:MACRO_AW];
      assign wr_maddr = wr_addr[MACRO_AW-1:0];
      assign rd_maddr = rd_addr[MACRO_AW-1:0];
    end else begin : g_one_row
      assign wr_row   = {ROW_W{1'b0}};
      assign rd_row   = {ROW_W{1'b0}};
      assign wr_maddr = {{(MACRO_AW - ADDR_W) {1'b0}}, wr_addr};
      assign rd_maddr = {{(MACRO_AW - ADDR_W) {1'b0}}, rd_addr};
    end
  endgenerate

  // Write data and bit mask, padded to whole macro columns.
  wire [PAD_W-1:0] pad_wdata;
  wire [PAD_W-1:0] pad_wmask;
  // The padding bits of the last macro column are written as zero and never read.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PAD_W-1:0] pad_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WIDTH-1:0] bit_mask;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_mask
      assign bit_mask[lane*LANE_W+:LANE_W] = {LANE_W{wr_mask[lane]}};
    end
    if (PAD_W > WIDTH) begin : g_pad
      assign pad_wdata = {{(PAD_W - WIDTH) {1'b0}}, wr_data};
      assign pad_wmask = {{(PAD_W - WIDTH) {1'b0}}, bit_mask};
    end else begin : g_no_pad
      assign pad_wdata = wr_data;
      assign pad_wmask = bit_mask;
    end
  endgenerate

  reg  [ROW_W-1:0] rd_row_reg;
  wire [WIDTH-1:0] macro_rdata;

  always @(posedge rd_clk) begin
    if (rd_en) begin
      rd_row_reg <= rd_row;
    end
  end

  assign macro_rdata = pad_rdata[WIDTH-1:0];

  generate
    if (HOLD != 0) begin : g_hold
      reg             rd_fresh_reg;
      reg [WIDTH-1:0] hold_reg;
      // rd_fresh_reg qualifies data only: before the first read rd_data is undefined anyway.
      always @(posedge rd_clk) begin
        rd_fresh_reg <= rd_en;
      end
      always @(posedge rd_clk) begin
        if (rd_fresh_reg) begin
          hold_reg <= macro_rdata;
        end
      end
      assign rd_data = rd_fresh_reg ? macro_rdata : hold_reg;
    end else begin : g_no_hold
      assign rd_data = macro_rdata;
    end
  endgenerate

  genvar col;
  genvar row;
  generate
    for (col = 0; col < COLS; col = col + 1) begin : g_col
      wire [MACRO_W-1:0] row_rdata[0:ROWS-1];
      assign pad_rdata[col*MACRO_W+:MACRO_W] = row_rdata[rd_row_reg];
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire wen;
        wire ren;
        assign wen = wr_en && (wr_row == row);
        assign ren = rd_en && (rd_row == row);
        if (MACRO == 0) begin : g_m
          fakeregfile_32x46 u_rf (
              .wclk     (wr_clk),
              .rclk     (rd_clk),
              .wen_in   (wen),
              .waddr_in (wr_maddr),
              .wdata_in (pad_wdata[col*MACRO_W+:MACRO_W]),
              .wmask_in (pad_wmask[col*MACRO_W+:MACRO_W]),
              .ren_in   (ren),
              .raddr_in (rd_maddr),
              .rdata_out(row_rdata[row])
          );
        end else if (MACRO == 1) begin : g_m
          fakeregfile_64x64 u_rf (
              .wclk     (wr_clk),
              .rclk     (rd_clk),
              .wen_in   (wen),
              .waddr_in (wr_maddr),
              .wdata_in (pad_wdata[col*MACRO_W+:MACRO_W]),
              .wmask_in (pad_wmask[col*MACRO_W+:MACRO_W]),
              .ren_in   (ren),
              .raddr_in (rd_maddr),
              .rdata_out(row_rdata[row])
          );
        end else begin : g_m
          fakeregfile_128x64 u_rf (
              .wclk     (wr_clk),
              .rclk     (rd_clk),
              .wen_in   (wen),
              .waddr_in (wr_maddr),
              .wdata_in (pad_wdata[col*MACRO_W+:MACRO_W]),
              .wmask_in (pad_wmask[col*MACRO_W+:MACRO_W]),
              .ren_in   (ren),
              .raddr_in (rd_maddr),
              .rdata_out(row_rdata[row])
          );
        end
      end
    end
  endgenerate

endmodule
`endif
