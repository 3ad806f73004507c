// omr_ram_asap7: ASAP7 fakeram tiling behind omr_ram_1rw (compiled only with OMR_ASAP7).
// Function: the same single-port RAM as omr_ram_1rw, built from the one fakeram shape of the
//   asap7 platform that gives the least macro area for DEPTH and the lane width (area per
//   macro from the platform's Liberty files, typed in below). Each lane owns its own macro
//   columns, because the macros have no write mask; deep arrays stack rows of macros selected
//   by the high address bits. The chosen shape is the localparam MACRO.
// Latency: one cycle, as omr_ram_1rw. The macros do not hold their output across cycles without
//   a read, so with HOLD = 1 a hold register keeps rdata stable from the cycle after a read to
//   the next read; with HOLD = 0 rdata is the macros' output, defined only in that cycle.
// Handshakes: none.
`ifdef OMR_ASAP7
module omr_ram_asap7 #(
    parameter WIDTH = 64,
    parameter DEPTH = 256,
    parameter LANES = 1,
    parameter HOLD  = 1
) (
    input  wire                     clk,    // clock
    input  wire                     en,     // access enable
    input  wire                     we,     // 1: write, 0: read
    input  wire [        LANES-1:0] wmask,  // per-lane write enable
    input  wire [$clog2(DEPTH)-1:0] addr,   // word address
    input  wire [        WIDTH-1:0] wdata,  // write data
    output wire [        WIDTH-1:0] rdata   // read data
);

  localparam LANE_W = WIDTH / LANES;
  localparam ADDR_W = $clog2(DEPTH);
  localparam MACRO_OVERHEAD = 300;
  localparam NUM_SHAPES = 15;

  // Macro shapes: words, bits per word, area in 0.001 um2 (Liberty area attribute).
  function integer shape_depth;
    input integer m;
    begin
      case (m)
        0: shape_depth = 2048;  // fakeram7_2048x39
        1: shape_depth = 256;  // fakeram7_256x256
        2: shape_depth = 64;  // fakeram7_64x256
        3: shape_depth = 256;  // fakeram_256x128
        4: shape_depth = 256;  // fakeram_256x64
        5: shape_depth = 256;  // fakeram7_256x34
        6: shape_depth = 256;  // fakeram7_256x32
        7: shape_depth = 128;  // fakeram7_128x64
        8: shape_depth = 512;  // fakeram_512x8
        9: shape_depth = 64;  // fakeram7_64x28
        10: shape_depth = 64;  // fakeram7_64x25
        11: shape_depth = 64;  // fakeram_64x22
        12: shape_depth = 64;  // fakeram7_64x21
        13: shape_depth = 64;  // fakeram_64x20
        default: shape_depth = 32;  // fakeram_32x46
      endcase
    end
  endfunction

  function integer shape_width;
    input integer m;
    begin
      case (m)
        0: shape_width = 39;  // fakeram7_2048x39
        1: shape_width = 256;  // fakeram7_256x256
        2: shape_width = 256;  // fakeram7_64x256
        3: shape_width = 128;  // fakeram_256x128
        4: shape_width = 64;  // fakeram_256x64
        5: shape_width = 34;  // fakeram7_256x34
        6: shape_width = 32;  // fakeram7_256x32
        7: shape_width = 64;  // fakeram7_128x64
        8: shape_width = 8;  // fakeram_512x8
        9: shape_width = 28;  // fakeram7_64x28
        10: shape_width = 25;  // fakeram7_64x25
        11: shape_width = 22;  // fakeram_64x22
        12: shape_width = 21;  // fakeram7_64x21
        13: shape_width = 20;  // fakeram_64x20
        default: shape_width = 46;  // fakeram_32x46
      endcase
    end
  endfunction

  function integer shape_area;
    input integer m;
    begin
      case (m)
        0: shape_area = 3353857;  // fakeram7_2048x39
        1: shape_area = 2751883;  // fakeram7_256x256
        2: shape_area = 1517411;  // fakeram7_64x256
        3: shape_area = 1375941;  // fakeram_256x128
        4: shape_area = 687971;  // fakeram_256x64
        5: shape_area = 365484;  // fakeram7_256x34
        6: shape_area = 343985;  // fakeram7_256x32
        7: shape_area = 343985;  // fakeram7_128x64
        8: shape_area = 171993;  // fakeram_512x8
        9: shape_area = 75247;  // fakeram7_64x28
        10: shape_area = 67185;  // fakeram7_64x25
        11: shape_area = 59122;  // fakeram_64x22
        12: shape_area = 56435;  // fakeram7_64x21
        13: shape_area = 53748;  // fakeram_64x20
        default: shape_area = 61810;  // fakeram_32x46
      endcase
    end
  endfunction

  // Cost of one lane built from shape m, in um2: macros (rows times columns) times the macro
  // area plus MACRO_OVERHEAD for its placement halo and routing, so that of two tilings with
  // the same bits the one with fewer macros wins. Small enough for an integer.
  function integer lane_cost;
    input integer m;
    begin
      lane_cost = ((DEPTH + shape_depth(m) - 1) / shape_depth(m)) * (
          (LANE_W + shape_width(m) - 1) / shape_width(m)) * (shape_area(m) / 1000 + MACRO_OVERHEAD);
    end
  endfunction

  function integer best_shape;
    input integer unused;
    integer m;
    begin
      best_shape = 0;
      for (m = 1; m < NUM_SHAPES; m = m + 1) begin
        if (lane_cost(m) < lane_cost(best_shape)) begin
          best_shape = m;
        end
      end
    end
  endfunction

  localparam MACRO = best_shape(0);
  localparam MACRO_D = shape_depth(MACRO);
  localparam MACRO_W = shape_width(MACRO);
  localparam MACRO_AW = $clog2(MACRO_D);
  localparam ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
  localparam COLS = (LANE_W + MACRO_W - 1) / MACRO_W;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam PAD_W = COLS * MACRO_W;

  // Row select and macro address. A single row uses the whole address, zero-extended.
  wire [   ROW_W-1:0] row_sel;
  wire [MACRO_AW-1:0] macro_addr;

  generate
    if (ROWS > 1) begin : g_rows
      assign row_sel    = addr[ADDR_W-1:MACRO_AW];
      assign macro_addr = addr[MACRO_AW-1:0];
    end else begin : g_one_row
      assign row_sel    = {ROW_W{1'b0}};
      assign macro_addr = {{(MACRO_AW - ADDR_W) {1'b0}}, addr};
    end
  endgenerate

  // The row read in the previous cycle, and whether the previous cycle was a read.
  reg  [ROW_W-1:0] rd_row_reg;
  wire [WIDTH-1:0] macro_rdata;

  always @(posedge clk) begin
    if (en && !we) begin
      rd_row_reg <= row_sel;
    end
  end

  generate
    if (HOLD != 0) begin : g_hold
      reg             rd_fresh_reg;
      reg [WIDTH-1:0] hold_reg;
      // rd_fresh_reg is a datapath qualifier: before the first read rdata is undefined anyway.
      always @(posedge clk) begin
        rd_fresh_reg <= en && !we;
      end
      always @(posedge clk) begin
        if (rd_fresh_reg) begin
          hold_reg <= macro_rdata;
        end
      end
      assign rdata = rd_fresh_reg ? macro_rdata : hold_reg;
    end else begin : g_no_hold
      assign rdata = macro_rdata;
    end
  endgenerate

  genvar lane;
  genvar col;
  genvar row;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [PAD_W-1:0] lane_wdata;
      // The padding bits of the last macro column are written as zero and never read.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [PAD_W-1:0] lane_rdata;
      /* verilator lint_on UNUSEDSIGNAL */
      if (PAD_W > LANE_W) begin : g_pad
        assign lane_wdata = {{(PAD_W - LANE_W) {1'b0}}, wdata[lane*LANE_W+:LANE_W]};
      end else begin : g_no_pad
        assign lane_wdata = wdata[lane*LANE_W+:LANE_W];
      end
      assign macro_rdata[lane*LANE_W+:LANE_W] = lane_rdata[LANE_W-1:0];
      for (col = 0; col < COLS; col = col + 1) begin : g_col
        wire [MACRO_W-1:0] row_rdata[0:ROWS-1];
        assign lane_rdata[col*MACRO_W+:MACRO_W] = row_rdata[rd_row_reg];
        for (row = 0; row < ROWS; row = row + 1) begin : g_row
          wire ce;
          assign ce = en && (row_sel == row) && (!we || wmask[lane]);
          if (MACRO == 0) begin : g_m
            fakeram7_2048x39 u_ram (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (lane_wdata[col*MACRO_W+:MACRO_W]),
                .rd_out (row_rdata[row])
            );
          end else if (MACRO == 1) begin : g_m
            fakeram7_256x256 u_ram (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (lane_wdata[col*MACRO_W+:MACRO_W]),
                .rd_out (row_rdata[row])
            );
          end else if (MACRO == 2) begin : g_m
            fakeram7_64x256 u_ram (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (lane_wdata[col*MACRO_W+:MACRO_W]),
                .rd_out (row_rdata[row])
            );
          end else if (MACRO == 3) begin : g_m
            fakeram_256x128 u_ram (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (lane_wdata[col*MACRO_W+:MACRO_W]),
                .rd_out (row_rdata[row])
            );
          end else if (MACRO == 4) begin : g_m
            fakeram_256x64 u_ram (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (lane_wdata[col*MACRO_W+:MACRO_W]),
                .rd_out (row_rdata[row])
            );
          end else if (MACRO == 5) begin : g_m
            fakeram7_256x34 u_ram (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (lane_wdata[col*MACRO_W+:MACRO_W]),
                .rd_out (row_rdata[row])
            );
          end else if (MACRO == 6) begin : g_m
            fakeram7_256x32 u_ram (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (lane_wdata[col*MACRO_W+:MACRO_W]),
                .rd_out (row_rdata[row])
            );
          end else if (MACRO == 7) begin : g_m
            fakeram7_128x64 u_ram (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (lane_wdata[col*MACRO_W+:MACRO_W]),
                .rd_out (row_rdata[row])
            );
          end else if (MACRO == 8) begin : g_m
            fakeram_512x8 u_ram (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (lane_wdata[col*MACRO_W+:MACRO_W]),
                .rd_out (row_rdata[row])
            );
          end else if (MACRO == 9) begin : g_m
            fakeram7_64x28 u_ram (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (lane_wdata[col*MACRO_W+:MACRO_W]),
                .rd_out (row_rdata[row])
            );
          end else if (MACRO == 10) begin : g_m
            fakeram7_64x25 u_ram (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (lane_wdata[col*MACRO_W+:MACRO_W]),
                .rd_out (row_rdata[row])
            );
          end else if (MACRO == 11) begin : g_m
            fakeram_64x22 u_ram (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (lane_wdata[col*MACRO_W+:MACRO_W]),
                .rd_out (row_rdata[row])
            );
          end else if (MACRO == 12) begin : g_m
            fakeram7_64x21 u_ram (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (lane_wdata[col*MACRO_W+:MACRO_W]),
                .rd_out (row_rdata[row])
            );
          end else if (MACRO == 13) begin : g_m
            fakeram_64x20 u_ram (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (lane_wdata[col*MACRO_W+:MACRO_W]),
                .rd_out (row_rdata[row])
            );
          end else begin : g_m
            fakeram_32x46 u_ram (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (lane_wdata[col*MACRO_W+:MACRO_W]),
                .rd_out (row_rdata[row])
            );
          end
        end
      end
    end
  endgenerate

endmodule
`endif
