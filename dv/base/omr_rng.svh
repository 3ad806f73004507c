// omr_rng: xorshift64* generator. Each component owns one, seeded from the test seed and a
// hash of the component's name, so that adding a component does not change the stream of
// another. Scalars only (randomize() is not used: it is slow in Verilator).
class omr_rng;
  protected longint unsigned state;

  function new(int unsigned seed, string name = "");
    longint unsigned h = 64'hCBF2_9CE4_8422_2325;
    foreach (name[i]) h = (h ^ 64'(name[i])) * 64'h0000_0100_0000_01B3;
    state = 64'h9E37_79B9_7F4A_7C15 ^ (64'(seed) * 64'hBF58_476D_1CE4_E5B9) ^ h;
    if (state == 0) state = 1;
  endfunction

  // Uniform 32-bit value.
  function int unsigned next();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return 32'((state * 64'h2545_F491_4F6C_DD1D) >> 32);
  endfunction

  // Uniform 64-bit value.
  function longint unsigned next64();
    return {next(), next()};
  endfunction

  // Uniform in lo .. hi inclusive (hi >= lo).
  function int unsigned range(int unsigned lo, int unsigned hi);
    longint unsigned span = 64'(hi) - 64'(lo) + 1;
    return lo + 32'(64'(next()) % span);
  endfunction

  // True with a probability of pm per mille.
  function bit chance_pm(int unsigned pm);
    return (next() % 1000) < pm;
  endfunction

  // True with a probability of pct percent.
  function bit chance(int unsigned pct);
    return (next() % 100) < pct;
  endfunction

  function byte unsigned next_byte();
    return 8'(next());
  endfunction
endclass
