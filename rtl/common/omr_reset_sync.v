// omr_reset_sync: reset synchronizer for a reset request from another clock domain.
// Function: rst_in, a level from any domain, passes through a chain of STAGES flops clocked by
//   clk; rst_out is the last stage, so it is a synchronous reset of the clk domain.
// Latency: rst_out rises STAGES to STAGES+1 cycles of clk after rst_in rises and falls as long
//   after rst_in falls; both edges of rst_out are synchronous to clk.
// Handshakes: none. rst_in must stay high for at least two cycles of clk so that it is
//   sampled; a shorter request may be missed. The chain has no reset of its own: while rst_in
//   is high, every stage becomes 1 within STAGES cycles, whatever its power-up value.
module omr_reset_sync #(
    parameter STAGES = 2
) (
    input  wire clk,     // destination clock
    input  wire rst_in,  // reset request, level, from any domain
    output wire rst_out  // synchronous reset of the clk domain, active high
);

  generate
    if (STAGES < 2) begin : g_bad_stages
      $error("omr_reset_sync: STAGES must be at least 2");
    end
  endgenerate

  reg [STAGES-1:0] chain_reg;

  always @(posedge clk) begin
    chain_reg <= {chain_reg[STAGES-2:0], rst_in};
  end

  assign rst_out = chain_reg[STAGES-1];

endmodule
