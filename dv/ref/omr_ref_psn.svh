// omr_ref_psn: 24-bit PSN serial arithmetic (Transport format, PSN arithmetic): a is before b
// when (b - a) mod 2^24 is in 1 .. 2^23 - 1.
class omr_ref_psn;
  static function bit is_before(bit [23:0] a, bit [23:0] b);
    bit [23:0] d = b - a;
    return d != 0 && d < 24'h80_0000;
  endfunction

  static function bit not_after(bit [23:0] a, bit [23:0] b);
    return a == b || is_before(a, b);
  endfunction
endclass
