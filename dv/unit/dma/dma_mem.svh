// dma_mem: sparse byte memory in 64-byte lines. A byte never written reads as the background
// pattern bg(), a fixed function of its address, so that the read regions need no storage.
// Used twice, independently: as the AXI memory model's store (what the engine wrote) and as
// the reference model's expected image.
class dma_mem;
  bit [511:0] line[longint unsigned];

  // Background byte of an address: a mix of all address bits, so that a byte read from a
  // wrong address or lane differs from the expected one.
  static function byte unsigned bg(longint unsigned a);
    longint unsigned x = (a ^ 64'h5DEE_CE66_D1CE_4E5B) * 64'h9E37_79B9_7F4A_7C15;
    x ^= x >> 31;
    x *= 64'hBF58_476D_1CE4_E5B9;
    return x[7:0] ^ x[47:40];
  endfunction

  function byte unsigned get(longint unsigned a);
    longint unsigned         k = a >> 6;
    bit              [511:0] l;
    if (!line.exists(k)) return bg(a);
    l = line[k];
    return l[8*int'(a[5:0])+:8];
  endfunction

  function void set(longint unsigned a, byte unsigned v);
    longint unsigned         k = a >> 6;
    bit              [511:0] l;
    if (!line.exists(k)) begin
      for (int i = 0; i < 64; i++) l[8*i+:8] = bg((k << 6) | longint'(i));
    end else begin
      l = line[k];
    end
    l[8*int'(a[5:0])+:8] = v;
    line[k]              = l;
  endfunction

  // The beat of KEEP_W bytes at a bus-aligned address, byte i in lane i.
  function data_t get_beat(longint unsigned a);
    data_t d;
    for (int i = 0; i < KEEP_W; i++) d[8*i+:8] = get(a + longint'(i));
    return d;
  endfunction
endclass
