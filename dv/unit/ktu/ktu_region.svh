// ktu_region: one key table entry as the DRAM structures chapter lays it out (Key table and
// page lists): base virtual address, length, protection domain, rights, valid and paged flags,
// tag, and the physical address of the region (contiguous) or of its page list (paged). A
// paged region also holds its page list: one page-aligned physical address per 4 KB page, the
// first for the page that contains the base.
class ktu_region;
  int unsigned        index;
  bit          [ 7:0] tag;
  bit          [63:0] va;
  bit          [63:0] length;
  bit          [15:0] pd;
  bit          [ 3:0] rights;
  bit                 valid;
  bit                 paged;
  bit          [47:0] pa;  // contiguous: region's first byte; paged: page list address
  bit          [47:0] pages                                                            [$];

  function bit [31:0] key();
    return {index[23:0], tag};
  endfunction

  // Pages the region's range touches: (va + length - 1) / 4096 - va / 4096 + 1.
  function int unsigned n_pages();
    if (length == 0) return 1;
    return int'(((va + length - 1) >> 12) - (va >> 12)) + 1;
  endfunction

  // The 32 bytes of the entry, byte 0 first, multi-byte fields little-endian in memory as
  // the DMA engine's lane order delivers them (byte lane i is data[8*i +: 8]).
  function void bytes(ref byte unsigned b[KEY_ENTRY_BYTES]);
    for (int i = 0; i < KEY_ENTRY_BYTES; i++) b[i] = 0;
    for (int i = 0; i < 8; i++) b[i] = va[8*i+:8];
    for (int i = 0; i < 8; i++) b[8+i] = length[8*i+:8];
    b[16] = pd[7:0];
    b[17] = pd[15:8];
    b[18] = {4'b0, rights};
    b[19] = {6'b0, paged, valid};
    b[20] = tag;
    for (int i = 0; i < 6; i++) b[24+i] = pa[8*i+:8];
  endfunction

  function string str();
    return $sformatf(
        "key %0d/%02h va %h len %0h pd %0h rights %b valid %0d paged %0d %s %h (%0d pages)",
        index,
        tag,
        va,
        length,
        pd,
        rights,
        valid,
        paged,
        paged ? "list" : "pa",
        pa,
        pages.size()
    );
  endfunction
endclass
