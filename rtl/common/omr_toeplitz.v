// omr_toeplitz: pipelined Toeplitz hash (as used for receive-side steering).
// Function: input and key are bit strings taken MSB first: s_data[IN_W-1] is input bit 0 and
//   key[KEY_W-1] is key bit 0. The hash is the XOR, over every input bit i that is 1, of the
//   32 key bits i .. i+31 (key bit i becomes hash bit 31). Each hash bit is an AND-XOR tree
//   over the IN_W input bits.
// Pipeline: stage 1 XORs the terms of each group of GROUP_BITS input bits; stage 2 XORs the
//   groups. key is a configuration input: it must be stable while hashes are in flight.
// Latency: LATENCY = 2: m_valid and m_hash follow s_valid by 2 cycles; one input per cycle.
// Handshakes: none (no ready; a result is produced for every valid input).
`include "omr_defs.vh"

module omr_toeplitz #(
    parameter KEY_W      = 320,
    parameter IN_W       = 96,
    parameter GROUP_BITS = 32
) (
    input  wire             clk,      // clock
    input  wire             rst,      // synchronous reset, active high
    input  wire [KEY_W-1:0] key,      // hash key, bit KEY_W-1 first
    input  wire             s_valid,  // input valid
    input  wire [ IN_W-1:0] s_data,   // input bits, bit IN_W-1 first
    output wire             m_valid,  // result valid
    output wire [     31:0] m_hash    // Toeplitz hash
);

  // Cycles from s_valid to m_valid; no logic reads it here (exported as
  // OMR_TOEPLITZ_LATENCY in the shared header when defined there).
  /* verilator lint_off UNUSEDPARAM */
  localparam LATENCY = 2;
  /* verilator lint_on UNUSEDPARAM */
  localparam NG = (IN_W + GROUP_BITS - 1) / GROUP_BITS;

  generate
    if (IN_W < 1) begin : g_bad_in_w
      $error("omr_toeplitz: IN_W must be at least 1");
    end
    if (KEY_W < IN_W + 32) begin : g_bad_key_w
      $error("omr_toeplitz: KEY_W must be at least IN_W + 32");
    end
    if (GROUP_BITS < 1) begin : g_bad_group
      $error("omr_toeplitz: GROUP_BITS must be at least 1");
    end
`ifdef OMR_TOEPLITZ_LATENCY
    // The shared header exports the latency to users; the two must agree.
    if (LATENCY != `OMR_TOEPLITZ_LATENCY) begin : g_bad_latency
      $error("omr_toeplitz: LATENCY differs from OMR_TOEPLITZ_LATENCY in the shared header");
    end
`endif
  endgenerate

  // Input bit i (stream order) is s_data[IN_W-1-i]; its key window, hash bit 31 first, is
  // key[KEY_W-1-i -: 32].
  wire [      32*NG-1:0] part;
  reg  [      32*NG-1:0] s1_part_reg;
  reg                    s1_valid_reg;
  reg  [           31:0] hash_reg;
  reg  [           31:0] hash_next;
  reg                    s2_valid_reg;

  // Key bits past bit IN_W+30 (stream order) reach no window: the interface allows a key
  // longer than the input needs, such as the usual 320-bit key over a shorter tuple.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [KEY_W-IN_W-32:0] key_tail;
  /* verilator lint_on UNUSEDSIGNAL */
  assign key_tail = key[KEY_W-IN_W-32:0];

  genvar g;
  genvar i;
  generate
    for (g = 0; g < NG; g = g + 1) begin : g_group
      localparam LO = GROUP_BITS * g;
      localparam HI = (GROUP_BITS * (g + 1) < IN_W) ? GROUP_BITS * (g + 1) : IN_W;
      wire [32*(HI-LO)-1:0] term;
      for (i = LO; i < HI; i = i + 1) begin : g_bit
        assign term[32*(i-LO)+:32] = key[KEY_W-1-i-:32] & {32{s_data[IN_W-1-i]}};
      end
      // XOR of the group's terms.
      reg     [31:0] acc;
      integer        t;
      always @* begin
        acc = 32'd0;
        for (t = 0; t < HI - LO; t = t + 1) begin
          acc = acc ^ term[32*t+:32];
        end
      end
      assign part[32*g+:32] = acc;
    end
  endgenerate

  always @(posedge clk) begin
    if (s_valid) begin
      s1_part_reg <= part;
    end
  end

  integer k;
  always @* begin
    hash_next = 32'd0;
    for (k = 0; k < NG; k = k + 1) begin
      hash_next = hash_next ^ s1_part_reg[32*k+:32];
    end
  end

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      hash_reg <= hash_next;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= s_valid;
      s2_valid_reg <= s1_valid_reg;
    end
  end

  assign m_valid = s2_valid_reg;
  assign m_hash  = hash_reg;

endmodule
