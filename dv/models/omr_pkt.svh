// omr_pkt: the fields of a frame as the Transport format chapter lays them out, decoded by
// omr_wire::parse. is_ipv4_udp says the frame is IPv4/UDP to some port; is_transport that
// it also carries a whole transport header and CRC trailer. Checksum and CRC verdicts are
// computed from the bytes, independently of the fields' values.
class omr_pkt extends omr_transaction;
  // Ethernet and 802.1Q
  bit           [47:0] dmac;
  bit           [47:0] smac;
  bit                  vlan;
  bit           [15:0] vtci;
  bit           [15:0] etype;
  // IPv4
  bit                  is_ipv4_udp;
  bit           [ 3:0] ip_ver;
  bit           [ 3:0] ihl;
  bit           [ 7:0] tos;
  bit           [15:0] ip_len;
  bit           [15:0] ip_id;
  bit           [ 2:0] ip_flags;
  bit           [12:0] frag_off;
  bit           [ 7:0] ttl;
  bit           [ 7:0] proto;
  bit           [31:0] sip;
  bit           [31:0] dip;
  bit                  ip_csum_ok;
  // UDP
  bit           [15:0] sport;
  bit           [15:0] dport;
  bit           [15:0] udp_len;
  bit           [15:0] udp_csum;
  bit                  udp_csum_ok;
  // Transport header and trailer
  bit                  is_transport;
  bit           [ 7:0] opcode;
  bit           [ 7:0] th_flags;
  bit           [15:0] th_rsvd;
  bit           [31:0] dqpn;
  bit           [31:0] psn;
  bit           [63:0] raddr;
  bit           [31:0] msn;
  bit           [31:0] offset;
  bit           [ 7:0] syndrome;
  bit           [31:0] rkey;
  bit           [31:0] length;
  bit           [31:0] imm;
  byte unsigned        payload                                   [$];
  bit           [31:0] crc;
  bit                  crc_ok;
  int unsigned         l3_off;  // byte offset of the IPv4 header

  function bit ack_req();
    return th_flags[`OMR_THF_ACKREQ];
  endfunction

  virtual function string convert2string();
    if (!is_transport) return $sformatf("non-transport frame etype 0x%04h", etype);
    return $sformatf(
        "opc 0x%02h dqpn %0d psn %0d raddr 0x%0h len %0d pay %0d syn 0x%02h%s",
        opcode,
        dqpn,
        psn,
        raddr,
        length,
        payload.size(),
        syndrome,
        ack_req() ? " ackreq" : ""
    );
  endfunction
endclass
