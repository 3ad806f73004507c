// omr_cq: firmware's view of one completion queue: its ring and the next entry to poll.
// The phase expected at the consumer index starts at 1 and flips on every wrap.
class omr_cq;
  int unsigned     cqn;
  longint unsigned base;
  int unsigned     log_n;
  int unsigned     vec;
  int unsigned     ci;  // entries consumed, modulo 2^16
  bit              phase                                 = 1'b1;

  function int unsigned entries();
    return 1 << log_n;
  endfunction

  function longint unsigned entry_addr(int unsigned i);
    return base + 64'(i % entries()) * `OMR_CQE_BYTES;
  endfunction

  function void advance();
    ci = (ci + 1) & 32'hFFFF;
    if (ci % entries() == 0) phase = ~phase;
  endfunction
endclass
