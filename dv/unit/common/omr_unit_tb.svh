// Functions used by every common-cell unit test, included inside each test module.
// Randomness: one xorshift64* generator seeded from +seed=N (default 1). All stimulus of a test
// comes from it, so a seed reproduces a run whatever Verilator's own seed is.
// Failure: tb_fail prints `TEST FAILED: <reason>` and stops the simulation with $fatal.

longint unsigned tb_rng_state = 64'h9E37_79B9_7F4A_7C15;
int unsigned tb_seed = 1;

function automatic void tb_init_seed();
  if (!$value$plusargs("seed=%d", tb_seed)) tb_seed = 1;
  tb_rng_state = 64'h9E37_79B9_7F4A_7C15 ^ (64'(tb_seed) * 64'hBF58_476D_1CE4_E5B9);
  if (tb_rng_state == 0) tb_rng_state = 1;
  $display("seed %0d", tb_seed);
endfunction

function automatic int unsigned tb_rand();
  tb_rng_state ^= tb_rng_state >> 12;
  tb_rng_state ^= tb_rng_state << 25;
  tb_rng_state ^= tb_rng_state >> 27;
  return 32'((tb_rng_state * 64'h2545_F491_4F6C_DD1D) >> 32);
endfunction

// Uniform in lo .. hi (inclusive), hi - lo below 2**32 - 1.
function automatic int unsigned tb_range(int unsigned lo, int unsigned hi);
  return lo + (tb_rand() % (hi - lo + 1));
endfunction

// True with a probability of pct percent.
function automatic bit tb_chance(int unsigned pct);
  return (tb_rand() % 100) < pct;
endfunction

function automatic void tb_fail(string msg);
  $display("TEST FAILED: %s", msg);
  $fatal(1, "%s", msg);
endfunction
