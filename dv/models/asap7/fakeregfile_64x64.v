// fakeregfile_64x64: simulation model of the ASAP7 platform's 64-word by 64-bit register
// file, for simulations compiled with OMR_ASAP7: the ports of its LEF, the behaviour of
// omr_rf_macro_model (this folder).
module fakeregfile_64x64 (
    input  wire        wclk,      // write clock
    input  wire        rclk,      // read clock
    input  wire        wen_in,    // write enable
    input  wire [ 5:0] waddr_in,  // write address
    input  wire [63:0] wdata_in,  // write data
    input  wire [63:0] wmask_in,  // per-bit write mask
    input  wire        ren_in,    // read enable
    input  wire [ 5:0] raddr_in,  // read address
    output wire [63:0] rdata_out  // read data, after the read edge
);

  omr_rf_macro_model #(
      .DEPTH(64),
      .WIDTH(64)
  ) u_model (
      .wclk     (wclk),
      .rclk     (rclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out)
  );

endmodule
