// txb_cfg: the builder's configuration inputs (global registers MAC_LO/HI, IP, UDP_PORT,
// TTL). A MAC address is held as a value whose bits [47:40] are the first byte sent, as the
// header descriptor's DMAC is (Unit interfaces, Header descriptor).
class txb_cfg;
  bit [47:0] mac;
  bit [31:0] ip;
  bit [15:0] udp_port;
  bit [ 7:0] ttl;

  function void randomize_from(omr_rng rng);
    mac      = {8'h02, rng.next_byte(), rng.next()};
    ip       = rng.next();
    udp_port = 16'(rng.next());
    ttl      = rng.next_byte();
  endfunction

  function string convert2string();
    return $sformatf("mac %012h ip %08h udp port %04h ttl %0d", mac, ip, udp_port, ttl);
  endfunction
endclass
