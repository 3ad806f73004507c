// dma_rd_txn: base of every transaction the engine reads memory for (a read client's request
// or one gather fragment). It records the AXI bursts the scoreboard attributed to it and, per
// bus beat of its extent (the bus-aligned beats holding its bytes), whether the beat was
// requested on AR, returned on R and returned with an error response. no_read marks a
// gather fragment with err set: the engine must not read it.
class dma_rd_txn;
  static int unsigned next_id;
  int unsigned        id;
  string              who;
  longint unsigned    addr;
  int                 len;
  bit                 no_read;
  longint unsigned    ext_lo;  // first beat address of the extent
  int                 n_ext;  // beats in the extent
  dma_axi_burst       bursts                                      [ $];
  bit                 beat_req                                    [];
  bit                 beat_ret                                    [];
  bit                 beat_err                                    [];
  longint             created;

  function void init(string who, longint unsigned addr, int len, bit no_read, longint cycle);
    this.id      = next_id++;
    this.who     = who;
    this.addr    = addr;
    this.len     = len;
    this.no_read = no_read;
    this.created = cycle;
    ext_lo       = (addr / KEEP_L) * KEEP_L;
    n_ext        = (len == 0) ? 0 : int'((addr + longint'(len) - 1) / KEEP_L - addr / KEEP_L + 1);
    beat_req     = new[n_ext];
    beat_ret     = new[n_ext];
    beat_err     = new[n_ext];
  endfunction

  // The range of 64-byte lines the transaction touches, for the allocator: in-flight reads
  // never share a line, so that every AXI read burst belongs to exactly one transaction.
  function longint unsigned line_lo();
    return addr >> 6;
  endfunction

  function longint unsigned line_hi();
    return (addr + longint'(len) + 63) >> 6;
  endfunction

  // Bus-aligned [lo, hi) inside the extent.
  function bit ext_holds(longint unsigned lo, longint unsigned hi);
    return n_ext > 0 && lo >= ext_lo && hi <= ext_lo + longint'(n_ext * KEEP_W);
  endfunction

  function bit ext_touches(longint unsigned lo, longint unsigned hi);
    return n_ext > 0 && lo < ext_lo + longint'(n_ext * KEEP_W) && hi > ext_lo;
  endfunction

  function bit all_returned();
    foreach (beat_ret[i]) if (!beat_ret[i]) return 1'b0;
    return 1'b1;
  endfunction

  // Was the bus beat holding byte address a returned with an error response?
  function bit byte_err(longint unsigned a);
    int b = int'((a - ext_lo) / KEEP_L);
    return beat_err[b];
  endfunction

  // Offset in this transaction of the first byte of its first burst that returned an error,
  // or -1. Bursts are ordered by address within the transaction.
  function int first_err_offset();
    longint unsigned best = '1;
    foreach (bursts[i]) begin
      if (bursts[i].any_err && bursts[i].addr < best) best = bursts[i].addr;
    end
    if (best == '1) return -1;
    return (best <= addr) ? 0 : int'(best - addr);
  endfunction

  function bit any_err();
    foreach (bursts[i]) if (bursts[i].any_err) return 1'b1;
    return 1'b0;
  endfunction

  function string str();
    return $sformatf("%s #%0d addr %h len %0d", who, id, addr, len);
  endfunction
endclass
