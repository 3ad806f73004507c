// omr_ram_2clk: synchronous one-read one-write RAM wrapper with separate write and read clocks.
// Function: DEPTH words of WIDTH bits. Per wr_clk cycle one write (wr_en) of a whole word; per
//   rd_clk cycle one read (rd_en), at independent addresses.
// Latency: rd_data carries the word one rd_clk cycle after rd_en and holds until the next read.
//   The caller orders a write before any read of its address by a handshake across the clocks
//   (as the Gray pointers of omr_async_fifo do); a read of a word being written in the same
//   interval returns undefined data. Content after reset is undefined.
// Handshakes: none; every access is accepted.
// Implementation: a behavioural register array by default. With OMR_ASAP7 defined, arrays above
//   FLOP_MAX_BITS bits are tiled from the ASAP7 fakeregfile macros, which have separate write and
//   read clocks (the shape with the least macro area; deep arrays stack rows selected by the high
//   address bits). A hold register on rd_clk keeps rd_data stable after a read, as the macros do
//   not promise to hold their output.
module omr_ram_2clk #(
    parameter WIDTH         = 32,
    parameter DEPTH         = 16,
    parameter FLOP_MAX_BITS = 1024
) (
    // write port, wr_clk domain
    input  wire                     wr_clk,   // write clock
    input  wire                     wr_en,    // write enable
    input  wire [$clog2(DEPTH)-1:0] wr_addr,  // write address, below DEPTH
    input  wire [        WIDTH-1:0] wr_data,  // write data
    // read port, rd_clk domain
    input  wire                     rd_clk,   // read clock
    input  wire                     rd_en,    // read enable
    input  wire [$clog2(DEPTH)-1:0] rd_addr,  // read address, below DEPTH
    output wire [        WIDTH-1:0] rd_data   // read data, one rd_clk cycle after rd_en
);

  generate
    if (WIDTH < 1) begin : g_bad_width
      $error("omr_ram_2clk: WIDTH must be at least 1");
    end
    if (DEPTH < 2) begin : g_bad_depth
      $error("omr_ram_2clk: DEPTH must be at least 2");
    end
    if (FLOP_MAX_BITS < 0) begin : g_bad_flop_max
      $error("omr_ram_2clk: FLOP_MAX_BITS must not be negative");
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
      always @(posedge wr_clk) begin
        if (wr_en) begin
          mem_reg[wr_addr] <= wr_data;
        end
      end
      always @(posedge rd_clk) begin
        if (rd_en) begin
          rd_data_reg <= mem_reg[rd_addr];
        end
      end
      assign rd_data = rd_data_reg;
    end
`ifdef OMR_ASAP7
    if (USE_MACRO != 0) begin : g_macro
      omr_rf_asap7 #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH),
          .LANES(1)
      ) u_asap7 (
          .wr_clk (wr_clk),
          .rd_clk (rd_clk),
          .wr_en  (wr_en),
          .wr_mask(1'b1),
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
