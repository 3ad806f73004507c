// omr_rf_macro_model: behavioural simulation model of an ASAP7 fakeregfile macro (one write
// port, one read port), DEPTH words of WIDTH bits, behind the per-shape models of this folder
// for simulations compiled with OMR_ASAP7. The platform ships no simulation model of these
// macros; the behaviour is what omr_rf_asap7 assumes of them:
// - write: at the rising edge of wclk with wen_in high, the bits of wdata_in whose wmask_in
//   bit is set are written at waddr_in;
// - read: at the rising edge of rclk with ren_in high, rdata_out takes the word at raddr_in as
//   it was before that edge (a read of the word written at the same edge returns the old
//   word); after an edge without ren_in, rdata_out is unknown (X), so a user that needs the
//   word to hold must keep it itself.
// Not a timing model; the word content is undefined until written.
module omr_rf_macro_model #(
    parameter DEPTH = 128,
    parameter WIDTH = 64
) (
    input  wire                     wclk,      // write clock
    input  wire                     rclk,      // read clock
    input  wire                     wen_in,    // write enable
    input  wire [$clog2(DEPTH)-1:0] waddr_in,  // write address
    input  wire [        WIDTH-1:0] wdata_in,  // write data
    input  wire [        WIDTH-1:0] wmask_in,  // per-bit write mask
    input  wire                     ren_in,    // read enable
    input  wire [$clog2(DEPTH)-1:0] raddr_in,  // read address
    output reg  [        WIDTH-1:0] rdata_out  // read data, after the read edge
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= {WIDTH{1'bx}};
    end
  end

endmodule
