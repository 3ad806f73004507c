// omr_component: base of every testbench component. A component has a hierarchical name, a
// parent, its own random generator (seeded from the test seed and its name), message
// helpers, run() (started by its owner, runs for the whole test) and end_check() (called by
// its owner once the test's traffic is over, for end-of-test conditions) and report_hang()
// (called by the watchdog when it fires). There are no
// phases beyond these two calls: an owner builds its children in its constructor.
virtual class omr_component;
  string        name;
  omr_component parent;
  omr_rng       rng;

  function new(string name, omr_component parent = null);
    this.name   = name;
    this.parent = parent;
    rng         = new(omr_seed::get(), full_name());
  endfunction

  function string full_name();
    return (parent == null) ? name : {parent.full_name(), ".", name};
  endfunction

  function void info(string msg, int level = 1);
    omr_report::info(full_name(), msg, level);
  endfunction

  function void warning(string msg);
    omr_report::warning(full_name(), msg);
  endfunction

  function void error(string msg);
    omr_report::error(full_name(), msg);
  endfunction

  function bit check(bit cond, string msg);
    return omr_report::check(cond, full_name(), msg);
  endfunction

  function void fatal(string msg);
    omr_report::fatal(full_name(), msg);
  endfunction

  // Called by the watchdog, when it fires, on every component handed to its add_reporter():
  // prints where the component's outstanding work stands.
  virtual function void report_hang();
  endfunction

  // Reads an integer plusarg +<plus>=N, or returns dflt.
  static function int plusarg_int(string plus, int dflt);
    int v;
    if ($value$plusargs({plus, "=%d"}, v)) return v;
    return dflt;
  endfunction

  static function string plusarg_str(string plus, string dflt);
    string v;
    if ($value$plusargs({plus, "=%s"}, v)) return v;
    return dflt;
  endfunction

  virtual task run();
  endtask

  virtual function void end_check();
  endfunction
endclass
