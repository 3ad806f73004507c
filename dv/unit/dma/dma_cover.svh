// dma_cover: named cover counters. Components count the situations the test plan and the
// bench's own list name; end of test prints every counter as `COVER <name> <count>`. A test
// that needs a situation to have happened (its scenario) checks it with need().
class dma_cover;
  longint unsigned cnt[string];

  function void hit(string what, longint unsigned n = 1);
    if (!cnt.exists(what)) cnt[what] = 0;
    cnt[what] += n;
  endfunction

  function void max_of(string what, longint unsigned v);
    if (!cnt.exists(what) || cnt[what] < v) cnt[what] = v;
  endfunction

  // The shape of a transfer's byte range: unaligned start or end, crossing a 1 KB or a 4 KB
  // boundary, one byte, 4096 bytes.
  function void range_shape(string who, longint unsigned addr, int len);
    longint unsigned last = addr + longint'(len) - 1;
    if (len == 0) return;
    if (addr % KEEP_L != 0) hit({who, "_unaligned_start"});
    if ((last + 1) % KEEP_L != 0) hit({who, "_unaligned_end"});
    if ((addr >> 10) != (last >> 10)) hit({who, "_crosses_1k"});
    if ((addr >> 12) != (last >> 12)) hit({who, "_crosses_4k"});
    if (len == 1) hit({who, "_len_1"});
    if (len == MAX_LEN) hit({who, "_len_4096"});
  endfunction

  function longint unsigned get(string what);
    return cnt.exists(what) ? cnt[what] : 0;
  endfunction

  function void need(string what, longint unsigned at_least = 1);
    void'(dma_log::check(
        get(
            what
        ) >= at_least,
        "cover",
        $sformatf(
            "the test's scenario needs %s at least %0d times, seen %0d", what, at_least, get(what))
    ));
  endfunction

  function void print();
    foreach (cnt[k]) $display("COVER %s %0d", k, cnt[k]);
  endfunction
endclass
