// omr_seed: the test's seed, read once from +seed=N (default 1). Every random choice of the
// environment comes from omr_rng generators derived from it, so a seed reproduces a run
// whatever Verilator's own seed is.
class omr_seed;
  static int unsigned value_q;
  static bit          read_q;

  static function int unsigned get();
    if (!read_q) begin
      if (!$value$plusargs("seed=%d", value_q)) value_q = 1;
      read_q = 1'b1;
    end
    return value_q;
  endfunction
endclass
