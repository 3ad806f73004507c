// omr_txb_fin: UDP checksum finisher of the TX frame builder, one per frame class.
// Function: adds, per frame, the header-part sum (from omr_txb_hsum), the payload sum (from
//   omr_csum16) and the sum of the four CRC trailer bytes, and produces the UDP checksum field
//   (inverted, 0 sent as 0xFFFF). The trailer is stored least significant byte first right
//   after the payload, so with an odd payload length its bytes sit at odd UDP offsets and its
//   sum is byte-swapped (RFC 1071 byte-order independence).
// Latency: three register stages; one frame per cycle; no stall. The caller pops its input
//   FIFOs only when all of a frame's inputs are present, and sizes the output FIFO for every
//   frame in flight, so nothing here needs back-pressure.
// Handshakes: s_valid (inputs popped this cycle) in, m_valid pulse out; no ready.
module omr_txb_fin (
    input  wire        clk,        // core clock
    input  wire        rst,        // synchronous reset, active high
    input  wire        s_valid,    // a frame's inputs
    input  wire [15:0] s_hdr_sum,  // folded header-part sum
    input  wire [15:0] s_pay_sum,  // folded payload sum (0 without payload)
    input  wire [31:0] s_crc,      // CRC-32 of transport header and payload
    input  wire        s_odd,      // payload length is odd
    output wire        m_valid,    // result valid (pulse)
    output wire [31:0] m_crc,      // CRC, passed through
    output wire [15:0] m_udp_csum  // UDP checksum field
);

  // Stage 1: trailer sum (folded, swapped for odd payload) and header plus payload.
  wire [16:0] crc_words;
  wire [15:0] crc_fold;
  wire [15:0] crc_sum;

  // Trailer bytes in wire order: crc[7:0], crc[15:8], crc[23:16], crc[31:24].
  assign crc_words = {1'b0, s_crc[7:0], s_crc[15:8]} + {1'b0, s_crc[23:16], s_crc[31:24]};
  // A carry out leaves at most 0xFFFE in the low half, so this increment cannot carry.
  assign crc_fold  = crc_words[15:0] + {15'd0, crc_words[16]};
  assign crc_sum   = s_odd ? {crc_fold[7:0], crc_fold[15:8]} : crc_fold;

  reg        v1_reg;
  reg        v2_reg;
  reg        v3_reg;
  reg [15:0] s1_crc_sum_reg;
  reg [16:0] s1_hp_sum_reg;
  reg [31:0] s1_crc_reg;
  reg [16:0] s2_fold_reg;
  reg [31:0] s2_crc_reg;
  reg [15:0] s3_csum_reg;
  reg [31:0] s3_crc_reg;

  always @(posedge clk) begin
    if (rst) begin
      v1_reg <= 1'b0;
      v2_reg <= 1'b0;
      v3_reg <= 1'b0;
    end else begin
      v1_reg <= s_valid;
      v2_reg <= v1_reg;
      v3_reg <= v2_reg;
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      s1_crc_sum_reg <= crc_sum;
      s1_hp_sum_reg  <= {1'b0, s_hdr_sum} + {1'b0, s_pay_sum};
      s1_crc_reg     <= s_crc;
    end
  end

  // Stage 2: total of the three parts (18 bits) and first fold.
  wire [17:0] total;

  assign total = {1'b0, s1_hp_sum_reg} + {2'd0, s1_crc_sum_reg};

  always @(posedge clk) begin
    if (v1_reg) begin
      s2_fold_reg <= {1'b0, total[15:0]} + {15'd0, total[17:16]};
      s2_crc_reg  <= s1_crc_reg;
    end
  end

  // Stage 3: end-around carry, inversion, and the UDP rule that a zero checksum is sent as
  // 0xFFFF (zero means "no checksum").
  wire [15:0] folded;
  wire [15:0] inverted;

  assign folded   = s2_fold_reg[15:0] + {15'd0, s2_fold_reg[16]};
  assign inverted = ~folded;

  always @(posedge clk) begin
    if (v2_reg) begin
      s3_csum_reg <= (inverted == 16'd0) ? 16'hFFFF : inverted;
      s3_crc_reg  <= s2_crc_reg;
    end
  end

  assign m_valid    = v3_reg;
  assign m_crc      = s3_crc_reg;
  assign m_udp_csum = s3_csum_reg;

endmodule
