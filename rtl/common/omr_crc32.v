// omr_crc32: pipelined CRC-32 (IEEE 802.3, reflected, init and final XOR all ones: zlib).
// Function: the CRC register S is linear over GF(2). One beat of N = DATA_W/8 bytes, byte 0
//   first, gives S' = A^N(S) ^ D(beat), where A advances S by one zero byte and D is a fixed
//   XOR network. Invalid bytes of the last beat are forced to zero, which is the CRC of the K
//   valid bytes followed by Z = N-K zero bytes; two stages after the loop undo the zero bytes
//   by applying A^-Z, as conditional steps by A^-1, A^-2, A^-4, ... All matrices are constant
//   functions evaluated at elaboration.
// Pipeline: stage 1 masks the beat and XORs per group of GROUP_LANES lanes; stage 2 is the
//   CRC register (the only loop); stages 3 and 4 remove the zero bytes and invert.
// Latency: LATENCY = 4: m_valid is high for one cycle, 4 cycles after the cycle of the
//   s_last beat, with m_crc. A new frame (s_first) may start in the cycle after s_last.
// Handshakes: none: a beat is taken in every cycle s_valid is high. s_keep is all ones except
//   on the last beat, where it is contiguous from bit 0 and not zero.
`include "omr_defs.vh"

module omr_crc32 #(
    parameter DATA_W      = 512,
    parameter GROUP_LANES = 16
) (
    input  wire                clk,      // clock
    input  wire                rst,      // synchronous reset, active high
    input  wire                s_valid,  // beat valid
    input  wire [  DATA_W-1:0] s_data,   // beat, byte 0 in bits 7:0 is first on the wire
    input  wire [DATA_W/8-1:0] s_keep,   // valid bytes of the beat
    input  wire                s_first,  // first beat of a frame
    input  wire                s_last,   // last beat of a frame
    output wire                m_valid,  // CRC of the frame just ended
    output wire [        31:0] m_crc     // zlib crc32 of the frame's valid bytes
);

  // Cycles from the s_last beat to m_valid; no logic reads it here (exported as
  // OMR_CRC32_LATENCY in the shared header when defined there).
  /* verilator lint_off UNUSEDPARAM */
  localparam LATENCY = 4;
  /* verilator lint_on UNUSEDPARAM */
  localparam N = DATA_W / 8;
  localparam ZW = $clog2(N);
  localparam NG = (N + GROUP_LANES - 1) / GROUP_LANES;
  localparam ZH = (ZW + 1) / 2;  // zero-byte steps removed in stage 3; the rest in stage 4
  localparam [31:0] POLY = 32'hEDB88320;
  localparam [31:0] INIT = 32'hFFFFFFFF;

  generate
    if (DATA_W < 32 || (1 << ZW) != N || 8 * N != DATA_W) begin : g_bad_data_w
      $error("omr_crc32: DATA_W must be 8 times a power of two, at least 32");
    end
    if (GROUP_LANES < 1) begin : g_bad_group
      $error("omr_crc32: GROUP_LANES must be at least 1");
    end
`ifdef OMR_CRC32_LATENCY
    // The shared header exports the latency to users; the two must agree.
    if (LATENCY != `OMR_CRC32_LATENCY) begin : g_bad_latency
      $error("omr_crc32: LATENCY differs from OMR_CRC32_LATENCY in the shared header");
    end
`endif
  endgenerate

  // One zero byte forward (A), and back (A^-1). The forward bit step is
  // v' = (v >> 1) ^ (v[0] ? POLY : 0); since POLY[31] = 1, v'[31] tells v[0].
  function [31:0] zbyte_fwd;
    input [31:0] s;
    integer        b;
    reg     [31:0] v;
    begin
      v = s;
      for (b = 0; b < 8; b = b + 1) begin
        v = v[0] ? ((v >> 1) ^ POLY) : (v >> 1);
      end
      zbyte_fwd = v;
    end
  endfunction

  function [31:0] zbyte_inv;
    input [31:0] s;
    integer        b;
    reg     [31:0] v;
    begin
      v = s;
      for (b = 0; b < 8; b = b + 1) begin
        v = v[31] ? (((v ^ POLY) << 1) | 32'd1) : (v << 1);
      end
      zbyte_inv = v;
    end
  endfunction

  // A^k (k >= 0) or A^-k of a vector.
  function [31:0] zpow;
    input [31:0] s;
    input integer k;
    input integer inverse;
    integer        i;
    reg     [31:0] v;
    begin
      v = s;
      for (i = 0; i < k; i = i + 1) begin
        v = (inverse != 0) ? zbyte_inv(v) : zbyte_fwd(v);
      end
      zpow = v;
    end
  endfunction

  // Matrix of A^k (or A^-k): column c, the image of state bit c, at bits 32*c +: 32.
  function [1023:0] zpow_mat;
    input integer k;
    input integer inverse;
    integer c;
    begin
      for (c = 0; c < 32; c = c + 1) begin
        zpow_mat[32*c+:32] = zpow(32'd1 << c, k, inverse);
      end
    end
  endfunction

  // Row o of a 32x32 matrix: the state bits that feed output bit o.
  function [31:0] mat_row;
    input [1023:0] mat;
    input [4:0] o;
    integer c;
    begin
      for (c = 0; c < 32; c = c + 1) begin
        mat_row[c] = mat[32*c+{27'd0, o}];
      end
    end
  endfunction

  // Matrix of D: input bit j of lane i contributes A^(N-i) applied to bit j, that is the
  // table entry of the byte advanced over the N-1-i bytes after it. Column 8*i+j.
  function [32*DATA_W-1:0] data_mat;
    input integer unused;
    integer         i;
    integer         j;
    reg     [255:0] vec;
    begin
      for (j = 0; j < 8; j = j + 1) begin
        vec[32*j+:32] = zbyte_fwd(32'd1 << j);
      end
      for (i = N - 1; i >= 0; i = i - 1) begin
        for (j = 0; j < 8; j = j + 1) begin
          data_mat[32*(8*i+j)+:32] = vec[32*j+:32];
          vec[32*j+:32]            = zbyte_fwd(vec[32*j+:32]);
        end
      end
    end
  endfunction

  function [DATA_W-1:0] data_row;
    input [32*DATA_W-1:0] mat;
    input [4:0] o;
    integer c;
    begin
      for (c = 0; c < DATA_W; c = c + 1) begin
        data_row[c] = mat[32*c+{27'd0, o}];
      end
    end
  endfunction

  localparam [32*DATA_W-1:0] D_MAT = data_mat(0);
  localparam [1023:0] FWD_MAT = zpow_mat(N, 0);

  localparam [31:0] INIT_ADV = zpow(INIT, N, 0);

  // ---------------------------------------------------------------------------------------
  // Stage 1: mask the invalid bytes, XOR per lane group, count the zero bytes
  // ---------------------------------------------------------------------------------------
  wire [DATA_W-1:0] data_masked;
  reg  [    ZW-1:0] zero_lanes;
  reg               s1_valid_reg;
  reg               s1_first_reg;
  reg               s1_last_reg;
  reg  [    ZW-1:0] s1_zero_reg;
  reg  [ 32*NG-1:0] s1_part_reg;
  wire [ 32*NG-1:0] part;

  genvar lane;
  genvar o;
  genvar g;
  generate
    for (lane = 0; lane < N; lane = lane + 1) begin : g_mask
      assign data_masked[8*lane+:8] = s_data[8*lane+:8] & {8{s_keep[lane]}};
    end
    for (o = 0; o < 32; o = o + 1) begin : g_drow
      localparam [DATA_W-1:0] ROW = data_row(D_MAT, o);
      for (g = 0; g < NG; g = g + 1) begin : g_group
        localparam LO = 8 * GROUP_LANES * g;
        localparam HI = (8 * GROUP_LANES * (g + 1) < DATA_W) ? 8 * GROUP_LANES * (g + 1) : DATA_W;
        assign part[32*g+o] = ^(data_masked[HI-1:LO] & ROW[HI-1:LO]);
      end
    end
  endgenerate

  // Zero bytes of the beat. s_keep is contiguous from bit 0, so its highest set bit K-1 is
  // the one-hot boundary keep[k] & !keep[k+1], and Z = N-1-(K-1) is the complement of its
  // index in ZW bits (N is a power of two).
  wire [ N-1:0] keep_edge;
  reg  [ZW-1:0] keep_top;

  assign keep_edge = s_keep & ~{1'b0, s_keep[N-1:1]};

  integer k;
  always @* begin
    keep_top = {ZW{1'b0}};
    for (k = 0; k < N; k = k + 1) begin
      if (keep_edge[k]) begin
        keep_top = keep_top | k[ZW-1:0];
      end
    end
    zero_lanes = ~keep_top;
  end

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
      s1_zero_reg  <= zero_lanes;
      s1_part_reg  <= part;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 2: the CRC register
  // ---------------------------------------------------------------------------------------
  reg  [  31:0] crc_reg;
  reg  [  31:0] crc_next;
  reg  [  31:0] beat_d;
  reg           s2_done_reg;
  reg  [ZW-1:0] s2_zero_reg;
  wire [  31:0] crc_adv;

  generate
    for (o = 0; o < 32; o = o + 1) begin : g_frow
      localparam [31:0] ROW = mat_row(FWD_MAT, o);
      assign crc_adv[o] = ^(crc_reg & ROW);
    end
  endgenerate

  integer gi;
  always @* begin
    beat_d = 32'd0;
    for (gi = 0; gi < NG; gi = gi + 1) begin
      beat_d = beat_d ^ s1_part_reg[32*gi+:32];
    end
  end

  always @* begin
    crc_next = (s1_first_reg ? INIT_ADV : crc_adv) ^ beat_d;
  end

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      crc_reg     <= crc_next;
      s2_zero_reg <= s1_zero_reg;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      s2_done_reg <= 1'b0;
    end else begin
      s2_done_reg <= s1_valid_reg && s1_last_reg;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stages 3 and 4: remove the zero bytes by A^-Z and invert
  // ---------------------------------------------------------------------------------------
  wire [32*(ZW+1)-1:0] undo;
  reg  [         31:0] s3_crc_reg;
  reg  [       ZW-1:0] s3_zero_reg;
  reg                  s3_done_reg;
  reg  [         31:0] s4_crc_reg;
  reg                  s4_done_reg;

  // undo[32*(b+1) +: 32] is undo[32*b +: 32] stepped back by 2^b zero bytes if bit b of Z is
  // set. Steps 0 .. ZH-1 read the stage-2 register, steps ZH .. ZW-1 the stage-3 register.
  genvar b;
  generate
    for (b = 0; b < ZW; b = b + 1) begin : g_undo
      wire [31:0] src;
      wire [31:0] stepped;
      wire        sel;
      if (b == ZH) begin : g_from_s3
        assign src = s3_crc_reg;
      end else begin : g_chain
        assign src = undo[32*b+:32];
      end
      assign sel = (b < ZH) ? s2_zero_reg[b] : s3_zero_reg[b];
      localparam [1023:0] INV_MAT = zpow_mat(1 << b, 1);
      for (o = 0; o < 32; o = o + 1) begin : g_row
        localparam [31:0] ROW = mat_row(INV_MAT, o);
        assign stepped[o] = ^(src & ROW);
      end
      assign undo[32*(b+1)+:32] = sel ? stepped : src;
    end
  endgenerate
  assign undo[31:0] = crc_reg;

  always @(posedge clk) begin
    if (s2_done_reg) begin
      s3_crc_reg  <= undo[32*ZH+:32];
      s3_zero_reg <= s2_zero_reg;
    end
  end

  always @(posedge clk) begin
    if (s3_done_reg) begin
      s4_crc_reg <= ~undo[32*ZW+:32];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      s3_done_reg <= 1'b0;
      s4_done_reg <= 1'b0;
    end else begin
      s3_done_reg <= s2_done_reg;
      s4_done_reg <= s3_done_reg;
    end
  end

  assign m_valid = s4_done_reg;
  assign m_crc   = s4_crc_reg;

endmodule
