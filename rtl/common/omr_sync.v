// omr_sync: flop synchronizer for level signals crossing into the clk domain.
// Function: each of the WIDTH bits passes through its own chain of STAGES flops clocked by
//   clk. Bits are independent: only single-bit levels or Gray-coded values (at most one bit
//   changing per source clock) may pass through it; a multi-bit binary value may not.
// Latency: q follows d after STAGES to STAGES+1 cycles of clk, depending on the phase of the
//   source edge. A bit sampled during its transition resolves to its old or its new value.
// Handshakes: none.
// Reset: rst loads RST_VAL into every stage.
module omr_sync #(
    parameter             WIDTH   = 1,
    parameter             STAGES  = 2,
    parameter [WIDTH-1:0] RST_VAL = {WIDTH{1'b0}}
) (
    input  wire             clk,  // destination clock
    input  wire             rst,  // destination synchronous reset, active high
    input  wire [WIDTH-1:0] d,    // level from another clock domain
    output wire [WIDTH-1:0] q     // synchronized level
);

  generate
    if (WIDTH < 1) begin : g_bad_width
      $error("omr_sync: WIDTH must be at least 1");
    end
    if (STAGES < 2) begin : g_bad_stages
      $error("omr_sync: STAGES must be at least 2");
    end
  endgenerate

  // Stage 0 samples the asynchronous input; only stage STAGES-1 is used by logic.
  reg     [WIDTH-1:0] stage_reg[0:STAGES-1];

  integer             i;
  always @(posedge clk) begin
    if (rst) begin
      for (i = 0; i < STAGES; i = i + 1) begin
        stage_reg[i] <= RST_VAL;
      end
    end else begin
      stage_reg[0] <= d;
      for (i = 1; i < STAGES; i = i + 1) begin
        stage_reg[i] <= stage_reg[i-1];
      end
    end
  end

  assign q = stage_reg[STAGES-1];

endmodule
