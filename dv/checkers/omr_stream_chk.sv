// omr_stream_chk: the valid/ready channel rule of one stream, instantiated by the unit checkers
// for each of their channels: once valid is high without ready, valid stays high and the
// payload stays unchanged in the next cycle. MSG names the channel in the error message; with
// IDX at 0 or above it is a format with one %0d for the channel's index in a generate loop.
module omr_stream_chk #(
    parameter int    W   = 1,
    parameter string MSG = "omr_stream_chk: stream dropped or changed before ready",
    parameter int    IDX = -1
) (
    input logic         clk,
    input logic         rst,
    input logic         valid,
    input logic         ready,
    input logic [W-1:0] data
);
  a_hold :
  assert property (@(posedge clk) disable iff (rst) valid && !ready |=> valid && $stable(data))
  else if (IDX >= 0) $error("%s", $sformatf(MSG, IDX));
  else $error(MSG);
endmodule
