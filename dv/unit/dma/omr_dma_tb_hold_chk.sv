// omr_dma_tb_hold_chk: the channel rule of the interface chapter (Conventions, Channel
// handshake) for one channel the engine drives: once valid is high it stays high, with the
// payload unchanged, until the transfer. Instantiated by omr_dma_tb once per channel.
module omr_dma_tb_hold_chk #(
    parameter int    WIDTH = 1,
    parameter string NAME  = "channel"
) (
    input logic             clk,
    input logic             rst,
    input logic             valid,
    input logic             ready,
    input logic [WIDTH-1:0] payload
);
  a_hold :
  assert property (@(posedge clk) disable iff (rst) valid && !ready |=> valid && $stable(payload))
  else begin
    $display("TEST FAILED: %s: valid dropped or payload changed before ready", NAME);
    $error("omr_dma_tb_hold_chk: %s held rule", NAME);
  end
endmodule
