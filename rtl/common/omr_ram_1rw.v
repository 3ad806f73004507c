// omr_ram_1rw: synchronous single-port RAM wrapper.
// Function: DEPTH words of WIDTH bits in LANES write lanes of WIDTH/LANES bits. One access per
//   cycle: en && we writes the lanes selected by wmask at addr; en && !we reads addr.
// Latency: a read returns the word on rdata in the next cycle. With HOLD = 1 rdata holds its
//   value until the next read and a write never changes it; with HOLD = 0 rdata is defined only
//   in the cycle after the read (the macro tiling then has no hold register, and the flop model
//   drives X in the other cycles). Read and write of one address cannot collide (one
//   port). The content after reset is undefined: no caller may rely on it.
// Handshakes: none; every access is accepted.
// Implementation: a behavioural register array by default. With OMR_ASAP7 defined, arrays above
//   FLOP_MAX_BITS bits are tiled from the ASAP7 fakeram macros by omr_ram_asap7 (one macro column
//   set per lane, since the macros have no write mask); smaller arrays stay as flops.
module omr_ram_1rw #(
    parameter WIDTH         = 32,
    parameter DEPTH         = 256,
    parameter LANES         = 1,
    parameter FLOP_MAX_BITS = 1024,
    parameter HOLD          = 1
) (
    input  wire                     clk,    // clock
    input  wire                     en,     // access enable
    input  wire                     we,     // 1: write, 0: read (with en)
    input  wire [        LANES-1:0] wmask,  // per-lane write enable (with en && we)
    input  wire [$clog2(DEPTH)-1:0] addr,   // word address, below DEPTH
    input  wire [        WIDTH-1:0] wdata,  // write data
    output wire [        WIDTH-1:0] rdata   // read data, one cycle after the read
);

  localparam LANE_W = WIDTH / LANES;

  generate
    if (WIDTH < 1) begin : g_bad_width
      $error("omr_ram_1rw: WIDTH must be at least 1");
    end
    if (DEPTH < 2) begin : g_bad_depth
      $error("omr_ram_1rw: DEPTH must be at least 2");
    end
    if (LANES < 1 || LANE_W * LANES != WIDTH) begin : g_bad_lanes
      $error("omr_ram_1rw: LANES must be at least 1 and divide WIDTH");
    end
    if (FLOP_MAX_BITS < 0) begin : g_bad_flop_max
      $error("omr_ram_1rw: FLOP_MAX_BITS must not be negative");
    end
    if (HOLD != 0 && HOLD != 1) begin : g_bad_hold
      $error("omr_ram_1rw: HOLD must be 0 or 1");
    end
  endgenerate

`ifdef OMR_ASAP7
  localparam USE_MACRO = (WIDTH * DEPTH > FLOP_MAX_BITS) ? 1 : 0;
`else
  localparam USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO == 0) begin : g_flop
      reg [WIDTH-1:0] mem_reg   [0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;
      genvar lane;
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        always @(posedge clk) begin
          if (en && we && wmask[lane]) begin
            mem_reg[addr][lane*LANE_W+:LANE_W] <= wdata[lane*LANE_W+:LANE_W];
          end
        end
      end
      always @(posedge clk) begin
        if (en && !we) begin
          rdata_reg <= mem_reg[addr];
        end
      end
      if (HOLD != 0) begin : g_hold
        assign rdata = rdata_reg;
      end else begin : g_no_hold
        // Only the cycle after a read is defined; X elsewhere shows a caller that relies on it.
        reg rd_fresh_reg;
        always @(posedge clk) begin
          rd_fresh_reg <= en && !we;
        end
        assign rdata = rd_fresh_reg ? rdata_reg : {WIDTH{1'bx}};
      end
    end
`ifdef OMR_ASAP7
    if (USE_MACRO != 0) begin : g_macro
      omr_ram_asap7 #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH),
          .LANES(LANES),
          .HOLD (HOLD)
      ) u_asap7 (
          .clk  (clk),
          .en   (en),
          .we   (we),
          .wmask(wmask),
          .addr (addr),
          .wdata(wdata),
          .rdata(rdata)
      );
    end
`endif
  endgenerate

endmodule
