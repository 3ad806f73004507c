// dma_component: base of every bench component. A component has a name, its own random
// generator (seeded from +seed and its name) and four calls made by the environment:
// drive() at each falling clock edge (set the outputs for the coming rising edge), sample()
// one time unit before the rising edge (take the transfers that edge makes), reset_state()
// when the test applies reset, and end_check() once the traffic is over. busy() tells the
// environment whether the component still has work or expects something.
virtual class dma_component;
  string  name;
  dma_rng rng;

  function new(string name);
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    this.name = name;
    rng       = new(seed, name);
  endfunction

  function bit check(bit cond, string msg);
    return dma_log::check(cond, name, msg);
  endfunction

  function void error(string msg);
    dma_log::error(name, msg);
  endfunction

  function void info(string msg, int level = 1);
    dma_log::info(name, msg, level);
  endfunction

  static function int plusarg_int(string plus, int dflt);
    int v;
    if ($value$plusargs({plus, "=%d"}, v)) return v;
    return dflt;
  endfunction

  virtual function void drive(bit in_reset);
  endfunction

  virtual function void sample ();
  endfunction

  virtual function void reset_state();
  endfunction

  virtual function void end_check();
  endfunction

  virtual function bit busy();
    return 1'b0;
  endfunction

  virtual function string status();
    return "";
  endfunction
endclass
