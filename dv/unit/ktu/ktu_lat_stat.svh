// ktu_lat_stat: count, minimum, maximum and mean of a latency in cycles.
class ktu_lat_stat;
  string           name;
  longint unsigned n;
  longint unsigned sum;
  longint unsigned min_v;
  longint unsigned max_v;

  function new(string name);
    this.name = name;
  endfunction

  function void add(longint unsigned v);
    if (n == 0 || v < min_v) min_v = v;
    if (v > max_v) max_v = v;
    sum += v;
    n++;
  endfunction

  function real mean();
    return (n == 0) ? 0.0 : real'(sum) / real'(n);
  endfunction

  function string str();
    return $sformatf("%s: n=%0d min=%0d mean=%0.1f max=%0d", name, n, min_v, mean(), max_v);
  endfunction
endclass
