// ctx_line_model: reference state of one context line (one qid), byte by byte.
// c[b] is the set of values byte b of the line may have now, in the order of the requests
// answered so far; h[b] is the set of values DRAM may hold or come to hold for byte b: the
// value at the last point where DRAM was known, and every value the line has had since, any of
// which a write-back may have carried. Invariant: c[b] is a subset of h[b].
// A write sets c to the written value; INVAL makes the line DRAM's value again (c = h); a
// write-back error may lose the cached value (c = h); a FLUSH that completed, a reset, or the
// start of the test make DRAM known (c = h = the DRAM value). A response resolves c to the
// value observed. Sets hold one value until DRAM's value is uncertain, so most checks compare
// one expected value.
class ctx_line_model;
  int         qid;
  bit [255:0] c   [128];
  bit [255:0] h   [128];

  function new(int qid, bit [1023:0] dram);
    this.qid = qid;
    set_known(dram);
  endfunction

  static function bit [255:0] onehot(bit [7:0] v);
    return 256'(1) << v;
  endfunction

  function void set_known(bit [1023:0] v);
    for (int b = 0; b < 128; b++) begin
      c[b] = onehot(v[8*b+:8]);
      h[b] = c[b];
    end
  endfunction

  function void write(bit [1023:0] wdata, bit [127:0] wmask);
    for (int b = 0; b < 128; b++) begin
      if (wmask[b]) begin
        c[b] = onehot(wdata[8*b+:8]);
        h[b] = h[b] | c[b];
      end
    end
  endfunction

  // The cached value may have been lost: any value DRAM may hold is possible.
  function void widen();
    for (int b = 0; b < 128; b++) begin
      h[b] = h[b] | c[b];
      c[b] = h[b];
    end
  endfunction

  // Number of bytes of v outside the current sets; msg describes the first few.
  function int mismatches(bit [1023:0] v, output string msg);
    int n;
    n   = 0;
    msg = "";
    for (int b = 0; b < 128; b++) begin
      if (!c[b][v[8*b+:8]]) begin
        if (n < 4)
          msg = {msg, $sformatf(" byte %0d got %02h expected %s;", b, v[8*b+:8], set_str(c[b]))};
        n++;
      end
    end
    return n;
  endfunction

  // Number of bytes of v outside the DRAM sets h.
  function int mismatches_h(bit [1023:0] v, output string msg);
    int n;
    n   = 0;
    msg = "";
    for (int b = 0; b < 128; b++) begin
      if (!h[b][v[8*b+:8]]) begin
        if (n < 4)
          msg = {msg, $sformatf(" byte %0d got %02h expected %s;", b, v[8*b+:8], set_str(h[b]))};
        n++;
      end
    end
    return n;
  endfunction

  function void resolve(bit [1023:0] v);
    for (int b = 0; b < 128; b++) c[b] = onehot(v[8*b+:8]);
  endfunction

  // True when every byte has one possible value; v is that value.
  function bit exact(output bit [1023:0] v);
    bit one;
    one = 1;
    v   = '0;
    for (int b = 0; b < 128; b++) begin
      if ($countones(c[b]) != 1) one = 0;
      for (int x = 0; x < 256; x++) begin
        if (c[b][x]) begin
          v[8*b+:8] = 8'(x);
          break;
        end
      end
    end
    return one;
  endfunction

  static function string set_str(bit [255:0] s);
    string r;
    int    n;
    r = "";
    n = 0;
    for (int x = 0; x < 256; x++) begin
      if (s[x]) begin
        if (n < 6) r = {r, (n == 0) ? "" : "|", $sformatf("%02h", x)};
        n++;
      end
    end
    if (n > 6) r = {r, $sformatf("|...(%0d values)", n)};
    if (n == 0) r = "(none)";
    return r;
  endfunction
endclass
