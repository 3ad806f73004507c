// ctx_lat_stat: minimum, mean and maximum of a latency in cycles.
class ctx_lat_stat;
  string  name;
  longint n;
  longint sum;
  longint min_v;
  longint max_v;

  function new(string name);
    this.name = name;
    clear();
  endfunction

  function void clear();
    n     = 0;
    sum   = 0;
    min_v = 0;
    max_v = 0;
  endfunction

  function void add(longint v);
    if (n == 0 || v < min_v) min_v = v;
    if (n == 0 || v > max_v) max_v = v;
    sum += v;
    n++;
  endfunction

  function real mean();
    return (n == 0) ? 0.0 : real'(sum) / real'(n);
  endfunction

  // One parseable line: MEASURE <name> samples=N min=A mean=B max=C <extra>
  function void print(string extra = "");
    $display("MEASURE %s samples=%0d min=%0d mean=%0.1f max=%0d %s", name, n, min_v, mean(), max_v,
             extra);
  endfunction
endclass
