// omr_clk_if: a clock with its cycle count, for components that count or stamp cycles.
// cycle counts rising edges since time 0.
interface omr_clk_if (
    input logic clk
);
  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;
endinterface
