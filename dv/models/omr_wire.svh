// omr_wire: decoding and checking of frames in the Transport format chapter's layout, and the
// CRC-32 and ones'-complement sums it names. Written from that chapter alone; used by tests,
// monitors and (later) the reference model. All functions are static.
class omr_wire;
  // CRC-32 (IEEE 802.3, reflected, initial and final XOR all ones: zlib's crc32).
  static function bit [31:0] crc32(const ref byte unsigned b[$], input int unsigned from,
                                   input int unsigned n);
    bit [31:0] c = 32'hFFFF_FFFF;
    for (int unsigned i = from; i < from + n; i++) begin
      c ^= 32'(b[i]);
      for (int k = 0; k < 8; k++) c = c[0] ? ((c >> 1) ^ 32'hEDB8_8320) : (c >> 1);
    end
    return ~c;
  endfunction

  // Ones'-complement sum of n bytes from `from` (big-endian 16-bit words, odd byte padded),
  // added to `init`; returns the folded sum, not inverted.
  static function bit [15:0] csum16(const ref byte unsigned b[$], input int unsigned from,
                                    input int unsigned n, input bit [31:0] init = 0);
    bit [31:0] s = init;
    for (int unsigned i = 0; i < n; i += 2) begin
      s += 32'({b[from+i], (i + 1 < n) ? b[from+i+1] : 8'h00});
      s = (s & 32'hFFFF) + (s >> 16);
    end
    s = (s & 32'hFFFF) + (s >> 16);
    return s[15:0];
  endfunction

  static function bit [31:0] be32(const ref byte unsigned b[$], input int unsigned at);
    return {b[at], b[at+1], b[at+2], b[at+3]};
  endfunction

  static function bit [15:0] be16(const ref byte unsigned b[$], input int unsigned at);
    return {b[at], b[at+1]};
  endfunction

  static function bit [47:0] be48(const ref byte unsigned b[$], input int unsigned at);
    return {b[at], b[at+1], b[at+2], b[at+3], b[at+4], b[at+5]};
  endfunction

  // Decodes a frame. Fields past the end of a short frame stay zero, with the flags clear.
  static function omr_pkt parse(const ref byte unsigned b[$]);
    omr_pkt             p = new();
    int unsigned        o;
    int unsigned        th;
    int unsigned        udp_end;
    bit          [31:0] ps;
    if (b.size() < 14) return p;
    p.dmac  = be48(b, 0);
    p.smac  = be48(b, 6);
    p.etype = be16(b, 12);
    o       = 14;
    if (p.etype == `OMR_ETYPE_VLAN && b.size() >= 18) begin
      p.vlan  = 1'b1;
      p.vtci  = be16(b, 14);
      p.etype = be16(b, 16);
      o       = 18;
    end
    p.l3_off = o;
    if (p.etype != `OMR_ETYPE_IPV4 || b.size() < o + 20) return p;
    p.ip_ver = b[o][7:4];
    p.ihl = b[o][3:0];
    p.tos = b[o+1];
    p.ip_len = be16(b, o + 2);
    p.ip_id = be16(b, o + 4);
    p.ip_flags = b[o+6][7:5];
    p.frag_off = {b[o+6][4:0], b[o+7]};
    p.ttl = b[o+8];
    p.proto = b[o+9];
    p.sip = be32(b, o + 12);
    p.dip = be32(b, o + 16);
    p.ip_csum_ok = (p.ihl >= 5) && (b.size() >= o + 4 * p.ihl) &&
        (csum16(b, o, 4 * p.ihl) == 16'hFFFF);
    if (p.ip_ver != 4 || p.proto != `OMR_IPPROTO_UDP || b.size() < o + 4 * p.ihl + 8) return p;
    o             = o + 4 * p.ihl;
    p.is_ipv4_udp = 1'b1;
    p.sport       = be16(b, o);
    p.dport       = be16(b, o + 2);
    p.udp_len     = be16(b, o + 4);
    p.udp_csum    = be16(b, o + 6);
    udp_end       = o + 32'(p.udp_len);
    if (p.udp_len >= 8 && udp_end <= b.size()) begin
      // Pseudo-header: source, destination, protocol, UDP length.
      ps = 32'(p.sip[31:16]) + 32'(p.sip[15:0]) + 32'(p.dip[31:16]) + 32'(p.dip[15:0]) +
          32'(`OMR_IPPROTO_UDP) + 32'(p.udp_len);
      p.udp_csum_ok = (p.udp_csum != 0) && (csum16(b, o, 32'(p.udp_len), ps) == 16'hFFFF);
    end
    th = o + 8;
    if (p.udp_len < 8 + `OMR_TH_LEN + `OMR_CRC_LEN || udp_end > b.size()) return p;
    p.is_transport = 1'b1;
    p.opcode       = b[th+`OMR_TH_OPCODE];
    p.th_flags     = b[th+`OMR_TH_FLAGS];
    p.th_rsvd      = be16(b, th + 2);
    p.dqpn         = be32(b, th + 4);
    p.psn          = be32(b, th + 8);
    p.raddr        = {be32(b, th + 12), be32(b, th + 16)};
    p.msn          = be32(b, th + 12);
    p.offset       = be32(b, th + 16);
    p.syndrome     = b[th+`OMR_TH_SYNDROME];
    p.rkey         = be32(b, th + 20);
    p.length       = be32(b, th + 24);
    p.imm          = be32(b, th + 28);
    for (int unsigned i = th + `OMR_TH_LEN; i < udp_end - `OMR_CRC_LEN; i++)
    p.payload.push_back(b[i]);
    p.crc    = {b[udp_end-1], b[udp_end-2], b[udp_end-3], b[udp_end-4]};
    p.crc_ok = (p.crc == crc32(b, th, udp_end - `OMR_CRC_LEN - th));
    return p;
  endfunction

  static function bit is_write_opc(bit [7:0] opc);
    return opc <= `OMR_OPC_WRITE_ONLY_IMM;
  endfunction
endclass
