// omr_axis_if: one AXI4-Stream direction between an instance and the MAC model. For TX the
// instance drives tdata..tvalid and the model tready; for RX the model drives everything and
// tready is unused (the RX port has none).
interface omr_axis_if #(
    parameter int DATA_W = 512
) (
    input logic clk,
    input logic rst
);
  logic [  DATA_W-1:0] tdata;
  logic [DATA_W/8-1:0] tkeep;
  logic                tlast;
  logic                tuser;
  logic                tvalid;
  logic                tready;
endinterface
