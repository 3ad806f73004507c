// omr_rst_if: the two resets of one instance, each driven synchronously to its own clock by
// the environment (omr_node::reset and friends).
interface omr_rst_if (
    input logic core_clk,
    input logic mac_clk
);
  logic core_rst;
  logic mac_rst;
endinterface
