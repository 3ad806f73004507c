// omr_dram_alloc: bump allocator of the firmware's DRAM address space in one instance's
// memory model. Allocations never overlap and are never freed.
class omr_dram_alloc;
  longint unsigned next;
  longint unsigned limit;

  function new(longint unsigned base = 64'h0000_1000_0000,
               longint unsigned limit = 64'h1_0000_0000_0000);
    next       = base;
    this.limit = limit;
  endfunction

  // n bytes aligned to `align` (a power of two).
  function longint unsigned alloc(longint unsigned n, longint unsigned align = 64);
    longint unsigned a = (next + align - 1) & ~(align - 1);
    next = a + ((n == 0) ? 1 : n);
    if (next > limit) omr_report::error("dram_alloc", "address space exhausted");
    return a;
  endfunction
endclass
