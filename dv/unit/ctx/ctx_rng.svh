// ctx_rng: seeded pseudo-random generator (SplitMix64) of the bench. Every random choice of
// the bench comes from one of these, each component with its own stream derived from +seed=N,
// so a seed reproduces a run and one component's draws do not shift another's. It replaces
// randomize(), which is slow on Verilator.
class ctx_rng;
  bit [63:0] state;

  function new(bit [63:0] seed, bit [63:0] stream);
    state = seed ^ (stream * 64'hD1B54A32D192ED03);
    void'(next64());
  endfunction

  function bit [63:0] next64();
    bit [63:0] z;
    state = state + 64'h9E3779B97F4A7C15;
    z     = state;
    z     = (z ^ (z >> 30)) * 64'hBF58476D1CE4E5B9;
    z     = (z ^ (z >> 27)) * 64'h94D049BB133111EB;
    return z ^ (z >> 31);
  endfunction

  // Uniform integer in lo..hi (inclusive); lo when hi <= lo.
  function int range(int lo, int hi);
    bit [63:0] span;
    if (hi <= lo) return lo;
    span = 64'(hi - lo) + 64'd1;
    return lo + int'(next64() % span);
  endfunction

  // True with probability pct percent.
  function bit pct(int p);
    return range(0, 99) < p;
  endfunction

  // True with probability pm per mille.
  function bit permille(int pm);
    return range(0, 999) < pm;
  endfunction

  function bit [1023:0] line();
    bit [1023:0] v;
    for (int i = 0; i < 16; i++) v[64*i+:64] = next64();
    return v;
  endfunction

  function bit [127:0] bits128();
    return {next64(), next64()};
  endfunction

  // Index chosen with the given integer weights; -1 when all weights are zero.
  function int pick(int w[]);
    int total;
    int r;
    total = 0;
    foreach (w[i]) total += w[i];
    if (total <= 0) return -1;
    r = range(0, total - 1);
    foreach (w[i]) begin
      if (r < w[i]) return i;
      r -= w[i];
    end
    return -1;
  endfunction
endclass
