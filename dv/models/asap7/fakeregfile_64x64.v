// fakeregfile_64x64: behavioural simulation model of the ASAP7 platform's 64-word by 64-bit
// register file (one write port, one read port), for simulations compiled with OMR_ASAP7.
// The platform ships no simulation model of this macro; the ports are those of its LEF, and
// the behaviour is what omr_rf_asap7 assumes of it:
// - write: at the rising edge of wclk with wen_in high, the bits of wdata_in whose wmask_in
//   bit is set are written at waddr_in;
// - read: at the rising edge of rclk with ren_in high, rdata_out takes the word at raddr_in as
//   it was before that edge (a read of the word written at the same edge returns the old
//   word); after an edge without ren_in, rdata_out is unknown (X), so a user that needs the
//   word to hold must keep it itself.
// Not a timing model; the word content is undefined until written.
module fakeregfile_64x64 (
    input  wire        wclk,      // write clock
    input  wire        rclk,      // read clock
    input  wire        wen_in,    // write enable
    input  wire [ 5:0] waddr_in,  // write address
    input  wire [63:0] wdata_in,  // write data
    input  wire [63:0] wmask_in,  // per-bit write mask
    input  wire        ren_in,    // read enable
    input  wire [ 5:0] raddr_in,  // read address
    output reg  [63:0] rdata_out  // read data, after the read edge
);

  reg [63:0] mem[0:63];

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= {64{1'bx}};
    end
  end

endmodule
