// txb_crc32: reference CRC-32 written from the IEEE 802.3 definition (clause 3.2.9), bit by
// bit: the bits of the covered bytes in transmission order (each byte least significant bit
// first) are the coefficients of M(x); the first 32 bits are complemented, which is a shift
// register preset to all ones; the register divides by the generator polynomial
// G(x) = x^32 + x^26 + x^23 + x^22 + x^16 + x^12 + x^11 + x^10 + x^8 + x^7 + x^5 + x^4 + x^2
// + x + 1 (0x04C11DB7 with the x^31 term in bit 31); the remainder is complemented and sent
// x^31 first. value() returns the CRC as zlib's crc32 reports it (the transmitted bit stream
// read least significant bit first), so the trailer's bytes are value()[7:0] first (Transport
// format, Frame). The implementation is deliberately the unreflected shift register, unlike
// the table-free reflected loop of omr_wire, so the two do not share a mistake.
class txb_crc32;
  localparam bit [31:0] POLY = 32'h04C1_1DB7;

  static function bit [31:0] value(const ref byte unsigned b[$], input int unsigned from,
                                   input int unsigned n);
    bit [31:0] r = 32'hFFFF_FFFF;
    bit [31:0] rem;
    bit [31:0] v;
    bit        fb;
    for (int unsigned i = from; i < from + n; i++) begin
      for (int k = 0; k < 8; k++) begin
        fb = r[31] ^ b[i][k];
        r  = r << 1;
        if (fb) r = r ^ POLY;
      end
    end
    rem = ~r;
    // Transmitted x^31 first: bit k of the stream is rem[31-k]; zlib's value has stream bit k
    // in bit k.
    for (int k = 0; k < 32; k++) v[k] = rem[31-k];
    return v;
  endfunction

  // The CRC catalogue's check value of CRC-32 (ISO-HDLC, the 802.3 CRC): "123456789" gives
  // 0xCBF43926. Returns 1 when the reference reproduces it.
  static function bit self_test();
    byte unsigned s               [$];
    string        t = "123456789";
    foreach (t[i]) s.push_back(t[i]);
    return value(s, 0, s.size()) == 32'hCBF4_3926;
  endfunction
endclass
