// dma_addr_map: the bench's address map and address choices. Read clients and gather read
// only the read regions, which are never written, so that their expected data is the
// background pattern; writes and scatters go to the write regions. One region of each kind
// lies in the top 4 GB of the 48-bit space with address bit 31 clear; with +addr_bit31=1 it
// moves to the very top (bit 31 set, the read region ending at 2**48). The default avoids bit
// 31 because the bound checker omr_dma_split_chk misjudges such addresses (see the DMA unit
// testbench chapter, Known limits).
class dma_addr_map;
  localparam longint unsigned RD_BASE0 = 64'h0000_0000_4000_0000;
  localparam longint unsigned RD_HI_LOW = 64'h0000_FFFF_7F00_0000;
  localparam longint unsigned RD_HI_TOP = 64'h0000_FFFF_FF00_0000;
  localparam longint unsigned RD_SIZE = 64'h0000_0000_0100_0000;  // 16 MB each
  localparam longint unsigned WR_BASE0 = 64'h0000_0000_2000_0000;
  localparam longint unsigned WR_HI_LOW = 64'h0000_FFFF_7EC0_0000;
  localparam longint unsigned WR_HI_TOP = 64'h0000_FFFF_FEC0_0000;
  localparam longint unsigned WR_SIZE = 64'h0000_0000_0040_0000;  // 4 MB each
  localparam longint unsigned WR_DENSE = 64'h0000_0000_2100_0000;
  localparam longint unsigned WR_DENSE_SIZE = 64'h0000_0000_0000_4000;  // 16 KB for small writes

  static longint unsigned RD_BASE1 = RD_HI_LOW;
  static longint unsigned WR_BASE1 = WR_HI_LOW;

  // Chooses the high regions from +addr_bit31.
  static function void configure();
    int v;
    if ($value$plusargs("addr_bit31=%d", v) && v != 0) begin
      RD_BASE1 = RD_HI_TOP;
      WR_BASE1 = WR_HI_TOP;
    end
  endfunction

  // A read length: short, medium, long, a whole 4 KB, or a typical 64 / 128-byte record.
  static function int rd_len(dma_rng rng);
    int r = rng.range(0, 99);
    if (r < 20) return rng.range(1, 16);
    if (r < 40) return rng.range(17, 256);
    if (r < 65) return rng.range(257, MAX_LEN);
    if (r < 75) return MAX_LEN;
    if (r < 85) return rng.chance(50) ? 64 : 128;
    return rng.range(1, MAX_LEN);
  endfunction

  // A start address for len bytes in one of the regions [base, base+size): unaligned,
  // bus-aligned, 64-byte aligned, or placed so that the range crosses a 1 KB or 4 KB boundary.
  static function longint unsigned pick(dma_rng rng, longint unsigned base, longint unsigned size,
                                        int len);
    longint unsigned a;
    longint unsigned span = size - longint'(len);
    longint unsigned bnd;
    int              r = rng.range(0, 99);
    a = base + (rng.next64() % span);
    if (r < 35) begin
      // unaligned as drawn
    end else if (r < 55) begin
      a = (a / KEEP_L) * KEEP_L;
    end else if (r < 70) begin
      a = (a / 64) * 64;
    end else if (len >= 2) begin
      // Cross a boundary: 1 KB (r < 85) or 4 KB.
      bnd = (r < 85) ? 1024 : 4096;
      a   = ((a / bnd) + 1) * bnd;
      a   = a - longint'(rng.range(1, len - 1));
      if (a < base || a + longint'(len) > base + size) a = base + bnd - 1;
    end
    return a;
  endfunction

  static function longint unsigned pick_rd(dma_rng rng, int len);
    return pick(rng, rng.chance(70) ? RD_BASE0 : RD_BASE1, RD_SIZE, len);
  endfunction

  // A write destination; small writes often go to the dense region, so that neighbouring
  // writes share bus beats and 64-byte lines.
  static function longint unsigned pick_wr(dma_rng rng, int len);
    if (len <= 256 && rng.chance(50)) return pick(rng, WR_DENSE, WR_DENSE_SIZE, len);
    return pick(rng, rng.chance(70) ? WR_BASE0 : WR_BASE1, WR_SIZE, len);
  endfunction

  // A gather fragment of len bytes inside one 4 KB page of a read region.
  static function longint unsigned pick_frag(dma_rng rng, int len);
    longint unsigned page;
    longint unsigned base = rng.chance(70) ? RD_BASE0 : RD_BASE1;
    int              r = rng.range(0, 99);
    int              off;
    page = base + (rng.next64() % (RD_SIZE / PAGE_L)) * PAGE_L;
    if (len >= PAGE_BYTES) return page;
    if (r < 30) off = rng.range(0, PAGE_BYTES - len);
    else if (r < 55) off = (rng.range(0, PAGE_BYTES - len) / KEEP_W) * KEEP_W;
    else if (r < 75) off = PAGE_BYTES - len;  // ends on the page boundary
    else off = rng.range(0, PAGE_BYTES - len);
    return page + longint'(off);
  endfunction
endclass
