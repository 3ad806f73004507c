// omr_clk_gate: integrated clock gate, the only intended latch of the design.
// Function: gclk = clk while the enable is high. The enable (en or test_en) is captured by a
//   latch that is transparent while clk is low, so it may change anywhere in the low phase and
//   gclk never glitches: a change of en takes effect from the next rising edge of clk.
// Latency: none; gclk is clk, gated.
// Handshakes: none. en is a register output of the clk domain; test_en forces the clock on for
//   scan.
// Implementation: a behavioural latch and AND by default; with OMR_ASAP7 defined, the ASAP7
//   integrated clock-gating cell ICGx1_ASAP7_75t_R (pins CLK, ENA, SE, GCLK).
module omr_clk_gate (
    input  wire clk,      // clock
    input  wire en,       // functional enable, sampled by the latch while clk is low
    input  wire test_en,  // scan enable: clock on
    output wire gclk      // gated clock
);

`ifdef OMR_ASAP7
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (en),
      .SE  (test_en),
      .GCLK(gclk)
  );
`else
  reg en_latch;

  // The latch is the intended storage of a clock gate: transparent while clk is low.
  /* verilator lint_off LATCH */
  always @* begin
    if (!clk) begin
      en_latch = en || test_en;
    end
  end
  /* verilator lint_on LATCH */

  assign gclk = clk && en_latch;
`endif

endmodule
