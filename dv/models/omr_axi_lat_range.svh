// omr_axi_lat_range: an address range [lo, hi) on which the memory model delays every burst
// that touches it: extra_rd cycles more before a read burst's first beat may be sent, extra_wr
// cycles more before a write burst's B may be sent (on top of rd_lat and wr_lat). hits counts
// the bursts delayed; last_ready is the latest cycle from which a delayed burst's first R beat
// or B could be sent, so that a test can tell what came before or after it.
class omr_axi_lat_range;
  longint unsigned lo;
  longint unsigned hi;
  int unsigned     extra_rd;
  int unsigned     extra_wr;
  int unsigned     hits;
  longint unsigned last_ready;

  function new(longint unsigned lo, longint unsigned hi, int unsigned extra_rd,
               int unsigned extra_wr);
    this.lo       = lo;
    this.hi       = hi;
    this.extra_rd = extra_rd;
    this.extra_wr = extra_wr;
  endfunction

  function bit overlaps(longint unsigned addr, longint unsigned nbytes);
    return addr < hi && addr + nbytes > lo;
  endfunction
endclass
