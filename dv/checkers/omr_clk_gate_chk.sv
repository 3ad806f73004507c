// omr_clk_gate_chk: bound checker of omr_clk_gate.
// gclk is low whenever clk is low (checked just before each rising edge of clk), and during
// each high phase of clk it equals the enable (en or test_en) sampled at that rising edge
// (checked just before the falling edge), so the gated clock is whole pulses of clk only.
module omr_clk_gate_chk (
    input logic clk,
    input logic en,
    input logic test_en,
    input logic gclk
);

  logic en_at_rise;

  always_ff @(posedge clk) begin
    en_at_rise <= en || test_en;
  end

  a_low_phase :
  assert property (@(posedge clk) !gclk)
  else $error("omr_clk_gate_chk: gclk high while clk is low");

  a_high_phase :
  assert property (@(negedge clk) gclk == en_at_rise)
  else $error("omr_clk_gate_chk: gclk pulse differs from the enable sampled at the rising edge");

endmodule

bind omr_clk_gate omr_clk_gate_chk u_omr_clk_gate_chk (
    .clk    (clk),
    .en     (en),
    .test_en(test_en),
    .gclk   (gclk)
);
