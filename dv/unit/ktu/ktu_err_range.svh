// ktu_err_range: a DRAM address range [lo, hi) whose reads the DRAM model answers with an
// error (SLVERR or DECERR), as the memory models' error-by-address-range knob does.
class ktu_err_range;
  bit [`OMR_ADDR_W-1:0] lo;
  bit [`OMR_ADDR_W-1:0] hi;

  function new(bit [`OMR_ADDR_W-1:0] lo, bit [`OMR_ADDR_W-1:0] hi);
    this.lo = lo;
    this.hi = hi;
  endfunction

  // True when [a, a + n) overlaps the range.
  function bit hits(bit [`OMR_ADDR_W-1:0] a, int unsigned n);
    return (a < hi) && (a + `OMR_ADDR_W'(n) > lo);
  endfunction
endclass
