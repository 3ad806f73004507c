// omr_mr: a registered memory region: its key table entry and where its bytes live in the
// instance's DRAM (one contiguous physical range, or 4 KB pages listed in a page list).
class omr_mr;
  int unsigned index;
  bit [7:0] tag;
  bit [63:0] va;
  bit [63:0] len;
  bit [15:0] pd;
  bit [7:0] rights;
  bit paged;
  longint unsigned pa;  // contiguous: physical address of va
  longint unsigned page_list;  // paged: address of the page list
  longint unsigned pages[$];  // paged: physical page of each 4 KB virtual page from va's

  function bit [31:0] key();
    return {index[23:0], tag};
  endfunction

  function longint unsigned va2pa(bit [63:0] a);
    if (!paged) return pa + (a - va);
    return pages[(a>>12)-(va>>12)] + (a & 64'hFFF);
  endfunction

  // Bytes of the region at virtual address a, through the memory model's backdoor.
  function void write_va(omr_axi_mem mem, bit [63:0] a, const ref byte unsigned b[$]);
    foreach (b[i]) mem.write8(va2pa(a + 64'(i)), b[i]);
  endfunction

  function void read_va(omr_axi_mem mem, bit [63:0] a, int unsigned n, ref byte unsigned b[$]);
    b.delete();
    for (int unsigned i = 0; i < n; i++) b.push_back(mem.read8(va2pa(a + 64'(i))));
  endfunction

  // The 32-byte key table entry.
  function void entry_bytes(ref byte unsigned b[$]);
    bit [63:0] ppa = paged ? 64'(page_list) : 64'(pa);
    b.delete();
    repeat (`OMR_KEY_BYTES) b.push_back(8'h00);
    for (int i = 0; i < 8; i++) begin
      b[`OMR_KE_VA+i]  = va[8*i+:8];
      b[`OMR_KE_LEN+i] = len[8*i+:8];
      b[`OMR_KE_PA+i]  = ppa[8*i+:8];
    end
    b[`OMR_KE_PD]     = pd[7:0];
    b[`OMR_KE_PD+1]   = pd[15:8];
    b[`OMR_KE_RIGHTS] = rights;
    b[`OMR_KE_FLAGS]  = 8'(1 << `OMR_KEF_VALID) | (paged ? 8'(1 << `OMR_KEF_PAGED) : 8'h00);
    b[`OMR_KE_TAG]    = tag;
  endfunction
endclass
