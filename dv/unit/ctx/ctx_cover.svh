// ctx_cover: cover points of the bench, as named event counters. A test names the points it
// exists to reach with require(); the end-of-test check fails the test for any required point
// that stayed at zero. Counters, not covergroups: Verilator's get_coverage() returns 0, so a
// covergroup could not be checked from inside the test.
class ctx_cover;
  int    count[string];
  string required[$];

  function void hit(string name, int n = 1);
    if (!count.exists(name)) count[name] = 0;
    count[name] += n;
  endfunction

  function int get(string name);
    return count.exists(name) ? count[name] : 0;
  endfunction

  function void require(string name);
    required.push_back(name);
    if (!count.exists(name)) count[name] = 0;
  endfunction

  function void report();
    foreach (count[k]) $display("COVER %s=%0d", k, count[k]);
  endfunction

  function void check_required();
    foreach (required[i]) begin
      ctx_report::check(get(required[i]) > 0, $sformatf(
                        "required cover point %s was not reached", required[i]));
    end
  endfunction
endclass
