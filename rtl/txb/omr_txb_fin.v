// omr_txb_fin: UDP checksum finisher of the TX frame builder, one per frame class.
// Function: adds, per frame, the header-part sum (from omr_txb_hsum), the payload sum (from
//   omr_csum16) and the sum of the four CRC trailer bytes, and produces the UDP checksum field
//   (inverted, 0 sent as 0xFFFF). The trailer is stored least significant byte first right
//   after the payload, so with an odd payload length its bytes sit at odd UDP offsets: its
//   words are byte-swapped before the add (ones'-complement sums commute with a byte swap,
//   RFC 1071). s_info is carried alongside, unchanged.
// Latency: two register stages; one frame per cycle; no stall. The caller pops its inputs only
//   when all of a frame's inputs are present and has room for every result, so nothing here
//   needs back-pressure.
// Handshakes: s_valid (inputs taken this cycle) in, m_valid pulse out; no ready.
module omr_txb_fin #(
    parameter INFO_W = 1  // width of the field carried alongside
) (
    input  wire              clk,         // core clock
    input  wire              rst,         // synchronous reset, active high
    input  wire              s_valid,     // a frame's inputs
    input  wire [      15:0] s_hdr_sum,   // folded header-part sum
    input  wire [      15:0] s_pay_sum,   // folded payload sum (0 without payload)
    input  wire [      31:0] s_crc,       // CRC-32 of transport header and payload
    input  wire              s_odd,       // payload length is odd
    input  wire [INFO_W-1:0] s_info,      // carried to m_info
    output wire              m_valid,     // result valid (pulse)
    output wire [      31:0] m_crc,       // CRC, passed through
    output wire [      15:0] m_udp_csum,  // UDP checksum field
    output wire [INFO_W-1:0] m_info       // s_info of the frame
);

  generate
    if (INFO_W < 1) begin : g_bad_info_w
      $error("omr_txb_fin: INFO_W must be at least 1");
    end
  endgenerate

  // Stage 1: the four 16-bit words (header part, payload, two trailer words) in one sum of
  // 18 bits: a carry-save level and one 18-bit add.
  wire [15:0] crc_w0;
  wire [15:0] crc_w1;
  wire [17:0] total;

  // Trailer bytes in wire order: crc[7:0], crc[15:8], crc[23:16], crc[31:24]; an even offset
  // makes the first byte of each pair the high byte.
  assign crc_w0 = s_odd ? {s_crc[15:8], s_crc[7:0]} : {s_crc[7:0], s_crc[15:8]};
  assign crc_w1 = s_odd ? {s_crc[31:24], s_crc[23:16]} : {s_crc[23:16], s_crc[31:24]};
  assign total  = {2'd0, s_hdr_sum} + {2'd0, s_pay_sum} + {2'd0, crc_w0} + {2'd0, crc_w1};

  reg              v1_reg;
  reg              v2_reg;
  reg [      17:0] s1_total_reg;
  reg [      31:0] s1_crc_reg;
  reg [INFO_W-1:0] s1_info_reg;
  reg [      15:0] s2_csum_reg;
  reg [      31:0] s2_crc_reg;
  reg [INFO_W-1:0] s2_info_reg;

  always @(posedge clk) begin
    if (rst) begin
      v1_reg <= 1'b0;
      v2_reg <= 1'b0;
    end else begin
      v1_reg <= s_valid;
      v2_reg <= v1_reg;
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      s1_total_reg <= total;
      s1_crc_reg   <= s_crc;
      s1_info_reg  <= s_info;
    end
  end

  // Stage 2: end-around carry (18 to 17 bits, then the last carry), inversion, and the UDP
  // rule that a zero checksum is sent as 0xFFFF (zero means "no checksum"). The second add
  // cannot carry: a first sum above 0xFFFF leaves at most 0x0001 in its low half.
  wire [16:0] fold1;
  wire [15:0] folded;
  wire [15:0] inverted;

  assign fold1    = {1'b0, s1_total_reg[15:0]} + {15'd0, s1_total_reg[17:16]};
  assign folded   = fold1[15:0] + {15'd0, fold1[16]};
  assign inverted = ~folded;

  always @(posedge clk) begin
    if (v1_reg) begin
      s2_csum_reg <= (inverted == 16'd0) ? 16'hFFFF : inverted;
      s2_crc_reg  <= s1_crc_reg;
      s2_info_reg <= s1_info_reg;
    end
  end

  assign m_valid    = v2_reg;
  assign m_crc      = s2_crc_reg;
  assign m_udp_csum = s2_csum_reg;
  assign m_info     = s2_info_reg;

endmodule
