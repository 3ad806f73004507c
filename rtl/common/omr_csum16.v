// omr_csum16: pipelined 16-bit ones'-complement sum (RFC 1071) of a frame.
// Function: byte 2k of a beat is the high byte and byte 2k+1 the low byte of word k; bytes
//   with s_keep low count as zero, so an odd last byte is padded with a zero low byte. Words
//   are added in a tree; the accumulator keeps its carry out of bit 31 and adds it back in
//   the next cycle (2^32 = 1 modulo 2^16-1), and the end folds it to 16 bits.
// Pipeline: stage 1 adds groups of four words, stage 2 groups of four stage-1 sums, stage 3
//   is the accumulator (the only loop), stage 4 folds. At most two short adds per stage.
// Latency: LATENCY = 4: m_valid is high for one cycle, 4 cycles after the cycle of the
//   s_last beat, with m_sum (folded, not inverted; 0 only when every word is 0). A new frame
//   may start in the cycle after s_last.
// Handshakes: none: a beat is taken in every cycle s_valid is high.
`include "omr_defs.vh"

module omr_csum16 #(
    parameter DATA_W = 512
) (
    input  wire                clk,      // clock
    input  wire                rst,      // synchronous reset, active high
    input  wire                s_valid,  // beat valid
    input  wire [  DATA_W-1:0] s_data,   // beat, byte 0 in bits 7:0
    input  wire [DATA_W/8-1:0] s_keep,   // valid bytes of the beat
    input  wire                s_first,  // first beat of a frame
    input  wire                s_last,   // last beat of a frame
    output wire                m_valid,  // sum of the frame just ended
    output wire [        15:0] m_sum     // folded ones'-complement sum
);

  // Cycles from the s_last beat to m_valid; no logic reads it here (exported as
  // OMR_CSUM16_LATENCY in the shared header when defined there).
  /* verilator lint_off UNUSEDPARAM */
  localparam LATENCY = 4;
  /* verilator lint_on UNUSEDPARAM */
  localparam N = DATA_W / 8;
  localparam WORDS = N / 2;
  localparam P1 = WORDS / 4;  // stage-1 sums, 18 bits each
  localparam P2 = (P1 + 3) / 4;  // stage-2 sums, 20 bits each
  localparam P1_PAD = 4 * P2;

  generate
    if (DATA_W < 64 || (DATA_W % 64) != 0) begin : g_bad_data_w
      $error("omr_csum16: DATA_W must be a multiple of 64");
    end
`ifdef OMR_CSUM16_LATENCY
    // The shared header exports the latency to users; the two must agree.
    if (LATENCY != `OMR_CSUM16_LATENCY) begin : g_bad_latency
      $error("omr_csum16: LATENCY differs from OMR_CSUM16_LATENCY in the shared header");
    end
`endif
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Stage 1: words of the masked beat, sums of four
  // ---------------------------------------------------------------------------------------
  wire [16*WORDS-1:0] words;
  wire [   18*P1-1:0] p1;
  reg                 s1_valid_reg;
  reg                 s1_first_reg;
  reg                 s1_last_reg;
  reg  [   18*P1-1:0] s1_sum_reg;

  genvar w;
  generate
    for (w = 0; w < WORDS; w = w + 1) begin : g_word
      assign words[16*w+:16] = {
        s_data[16*w+:8] & {8{s_keep[2*w]}}, s_data[16*w+8+:8] & {8{s_keep[2*w+1]}}
      };
    end
    for (w = 0; w < P1; w = w + 1) begin : g_p1
      wire [16:0] lo;
      wire [16:0] hi;
      assign lo           = {1'b0, words[64*w+:16]} + {1'b0, words[64*w+16+:16]};
      assign hi           = {1'b0, words[64*w+32+:16]} + {1'b0, words[64*w+48+:16]};
      assign p1[18*w+:18] = {1'b0, lo} + {1'b0, hi};
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= s_valid;
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      s1_first_reg <= s_first;
      s1_last_reg  <= s_last;
      s1_sum_reg   <= p1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 2: sums of four stage-1 sums
  // ---------------------------------------------------------------------------------------
  wire [18*P1_PAD-1:0] s1_pad;
  wire [    20*P2-1:0] p2;
  reg                  s2_valid_reg;
  reg                  s2_first_reg;
  reg                  s2_last_reg;
  reg  [    20*P2-1:0] s2_sum_reg;

  generate
    if (P1_PAD > P1) begin : g_pad
      assign s1_pad = {{(18 * (P1_PAD - P1)) {1'b0}}, s1_sum_reg};
    end else begin : g_no_pad
      assign s1_pad = s1_sum_reg;
    end
    for (w = 0; w < P2; w = w + 1) begin : g_p2
      wire [18:0] lo;
      wire [18:0] hi;
      assign lo           = {1'b0, s1_pad[72*w+:18]} + {1'b0, s1_pad[72*w+18+:18]};
      assign hi           = {1'b0, s1_pad[72*w+36+:18]} + {1'b0, s1_pad[72*w+54+:18]};
      assign p2[20*w+:20] = {1'b0, lo} + {1'b0, hi};
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      s2_first_reg <= s1_first_reg;
      s2_last_reg  <= s1_last_reg;
      s2_sum_reg   <= p2;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 3: accumulator with end-around carry at bit 32
  // ---------------------------------------------------------------------------------------
  reg     [32:0] acc_reg;
  reg     [32:0] acc_next;
  reg     [22:0] beat_sum;
  reg            s3_done_reg;

  integer        i;
  always @* begin
    beat_sum = 23'd0;
    for (i = 0; i < P2; i = i + 1) begin
      beat_sum = beat_sum + {3'd0, s2_sum_reg[20*i+:20]};
    end
  end

  always @* begin
    if (s2_first_reg) begin
      acc_next = {10'd0, beat_sum};
    end else begin
      acc_next = {1'b0, acc_reg[31:0]} + {32'd0, acc_reg[32]} + {10'd0, beat_sum};
    end
  end

  always @(posedge clk) begin
    if (s2_valid_reg) begin
      acc_reg <= acc_next;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      s3_done_reg <= 1'b0;
    end else begin
      s3_done_reg <= s2_valid_reg && s2_last_reg;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 4: fold to 16 bits. t <= 0x1FFFF; u <= 0x10000; the last fold cannot carry.
  // ---------------------------------------------------------------------------------------
  wire [16:0] fold_t;
  wire [16:0] fold_u;
  wire [15:0] fold_f;
  reg  [15:0] sum_reg;
  reg         s4_done_reg;

  assign fold_t = {1'b0, acc_reg[15:0]} + {1'b0, acc_reg[31:16]} + {16'd0, acc_reg[32]};
  assign fold_u = {1'b0, fold_t[15:0]} + {16'd0, fold_t[16]};
  assign fold_f = fold_u[15:0] + {15'd0, fold_u[16]};

  always @(posedge clk) begin
    if (s3_done_reg) begin
      sum_reg <= fold_f;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      s4_done_reg <= 1'b0;
    end else begin
      s4_done_reg <= s3_done_reg;
    end
  end

  assign m_valid = s4_done_reg;
  assign m_sum   = sum_reg;

endmodule
