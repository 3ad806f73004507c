// txb_frame_model: the frame the builder must send for an item, written from the Transport
// format chapter (Frame; Transport header) alone: Ethernet II (destination, source from the
// configuration, EtherType), an optional 802.1Q tag (TPID 0x8100 and the descriptor's tag
// control), IPv4 (version 4, IHL 5, TOS, total length, identification 0, DF set, fragment
// offset 0, TTL from the configuration, protocol 17, header checksum, source from the
// configuration, destination from the descriptor), UDP (source port from the descriptor,
// destination port from the configuration, length, checksum over the pseudo-header, the UDP
// header, the transport header, the payload and the CRC trailer, 0xFFFF when the sum gives
// zero), the 32-byte transport header as given, the payload and the CRC-32 trailer over
// transport header and payload, least significant byte first. A raw frame is its payload.
// field_at() names the field of a byte offset for mismatch reports.
class txb_frame_model;
  // Ones'-complement sum (RFC 1071) of n bytes from `from`, big-endian words, an odd last
  // byte padded with zero, added to init; folded, not inverted.
  static function bit [15:0] sum16(const ref byte unsigned b[$], input int unsigned from,
                                   input int unsigned n, input bit [31:0] init);
    bit [31:0] s = init;
    for (int unsigned i = 0; i < n; i += 2) begin
      s = s + {16'h0, b[from+i], (i + 1 < n) ? b[from+i+1] : 8'h00};
      s = {16'h0, s[15:0]} + {16'h0, s[31:16]};
    end
    s = {16'h0, s[15:0]} + {16'h0, s[31:16]};
    return s[15:0];
  endfunction

  static function void put16(ref byte unsigned b[$], input bit [15:0] v);
    b.push_back(v[15:8]);
    b.push_back(v[7:0]);
  endfunction

  static function void put32(ref byte unsigned b[$], input bit [31:0] v);
    put16(b, v[31:16]);
    put16(b, v[15:0]);
  endfunction

  // Offset of the IPv4 header: 14, or 18 with the tag.
  static function int unsigned l3_off(bit vlan);
    return vlan ? 18 : 14;
  endfunction

  static function void build(txb_item it, txb_cfg cfg, ref byte unsigned f[$]);
    int unsigned        ip;
    int unsigned        udp;
    int unsigned        th;
    int unsigned        plen = it.paylen();
    bit          [15:0] ip_len = 16'(20 + 8 + 32 + plen + 4);
    bit          [15:0] udp_len = 16'(8 + 32 + plen + 4);
    bit          [15:0] cs;
    bit          [31:0] crc;
    bit          [31:0] pseudo;
    f.delete();
    if (it.raw) begin
      f = it.payload;
      return;
    end
    for (int i = 5; i >= 0; i--) f.push_back(it.dmac[8*i+:8]);
    for (int i = 5; i >= 0; i--) f.push_back(cfg.mac[8*i+:8]);
    if (it.vlan) begin
      put16(f, 16'h8100);
      put16(f, it.vtci);
    end
    put16(f, 16'h0800);
    ip = f.size();
    f.push_back(8'h45);
    f.push_back(it.tos);
    put16(f, ip_len);
    put16(f, 16'h0000);  // identification
    put16(f, 16'h4000);  // DF, fragment offset 0
    f.push_back(cfg.ttl);
    f.push_back(8'd17);
    put16(f, 16'h0000);  // checksum, filled below
    put32(f, cfg.ip);
    put32(f, it.dip);
    cs       = ~sum16(f, ip, 20, 0);
    f[ip+10] = cs[15:8];
    f[ip+11] = cs[7:0];
    udp      = f.size();
    put16(f, it.sport);
    put16(f, cfg.udp_port);
    put16(f, udp_len);
    put16(f, 16'h0000);  // checksum, filled below
    th = f.size();
    for (int i = 0; i < 32; i++) f.push_back(it.th[8*i+:8]);
    for (int unsigned i = 0; i < plen; i++) f.push_back(it.payload[i]);
    crc = txb_crc32::value(f, th, 32 + plen);
    for (int i = 0; i < 4; i++) f.push_back(crc[8*i+:8]);
    pseudo = {16'h0, cfg.ip[31:16]} + {16'h0, cfg.ip[15:0]} + {16'h0, it.dip[31:16]} +
        {16'h0, it.dip[15:0]} + 32'd17 + {16'h0, udp_len};
    cs = ~sum16(f, udp, int'(udp_len), pseudo);
    if (cs == 16'h0000) cs = 16'hFFFF;
    f[udp+6] = cs[15:8];
    f[udp+7] = cs[7:0];
  endfunction

  // The field a byte offset of the expected frame of `it` belongs to.
  static function string field_at(txb_item it, int unsigned off);
    int unsigned ip = l3_off(it.vlan);
    int unsigned udp = ip + 20;
    int unsigned th = udp + 8;
    int unsigned pay = th + 32;
    if (it.raw) return "raw frame byte";
    if (off < 6) return "Ethernet destination";
    if (off < 12) return "Ethernet source";
    if (it.vlan && off < 14) return "802.1Q TPID";
    if (it.vlan && off < 16) return "802.1Q tag control";
    if (off < ip) return "EtherType";
    case (off - ip)
      0: return "IPv4 version/IHL";
      1: return "IPv4 TOS";
      2, 3: return "IPv4 total length";
      4, 5: return "IPv4 identification";
      6, 7: return "IPv4 flags/fragment offset";
      8: return "IPv4 TTL";
      9: return "IPv4 protocol";
      10, 11: return "IPv4 header checksum";
      12, 13, 14, 15: return "IPv4 source";
      16, 17, 18, 19: return "IPv4 destination";
      default: ;
    endcase
    if (off < udp + 2) return "UDP source port";
    if (off < udp + 4) return "UDP destination port";
    if (off < udp + 6) return "UDP length";
    if (off < th) return "UDP checksum";
    if (off < pay) return $sformatf("transport header byte %0d", off - th);
    if (off < pay + it.paylen()) return $sformatf("payload byte %0d", off - pay);
    return $sformatf("CRC trailer byte %0d", off - pay - it.paylen());
  endfunction
endclass
