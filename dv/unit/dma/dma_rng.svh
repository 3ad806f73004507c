// dma_rng: xorshift64* generator. Every component owns one, seeded from +seed and a hash of the
// component's name, so that one component's draws do not move another's and a seed reproduces
// a run. randomize() is not used (slow in Verilator).
class dma_rng;
  protected longint unsigned state;

  function new(int unsigned seed, string name);
    longint unsigned h = 64'hCBF2_9CE4_8422_2325;
    foreach (name[i]) h = (h ^ 64'(name[i])) * 64'h0000_0100_0000_01B3;
    state = 64'h9E37_79B9_7F4A_7C15 ^ (64'(seed) * 64'hBF58_476D_1CE4_E5B9) ^ h;
    if (state == 0) state = 1;
    void'(next());
  endfunction

  // Uniform 32-bit value.
  function int unsigned next();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return 32'((state * 64'h2545_F491_4F6C_DD1D) >> 32);
  endfunction

  function longint unsigned next64();
    return {next(), next()};
  endfunction

  // Uniform in lo .. hi inclusive; lo when hi < lo.
  function int unsigned range(int unsigned lo, int unsigned hi);
    longint unsigned span;
    if (hi <= lo) return lo;
    span = 64'(hi) - 64'(lo) + 1;
    return lo + 32'(64'(next()) % span);
  endfunction

  // True with a probability of pct percent.
  function bit chance(int unsigned pct);
    return (next() % 100) < pct;
  endfunction

  // True with a probability of pm per mille.
  function bit chance_pm(int unsigned pm);
    return (next() % 1000) < pm;
  endfunction

  function byte unsigned next_byte();
    return 8'(next());
  endfunction

  // A full data beat of random bits.
  function data_t beat();
    data_t d;
    for (int i = 0; i < DATA_W / 32; i++) d[32*i+:32] = next();
    return d;
  endfunction
endclass
