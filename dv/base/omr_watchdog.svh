// omr_watchdog: cycle watchdog. After `limit` cycles of its clock (+max_cycles=N overrides
// the owner's value) it prints the note of what was pending, calls report_hang() of every
// component given to add_reporter() (where their outstanding work stands), then prints
// `TEST FAILED: watchdog` and calls $fatal. A test that needs more time calls extend().
class omr_watchdog extends omr_component;
  virtual omr_clk_if vif;
  longint unsigned   limit;
  string             note;
  omr_component      reporters[$];

  function new(string name, omr_component parent, virtual omr_clk_if vif, longint unsigned limit);
    super.new(name, parent);
    this.vif   = vif;
    this.limit = longint'(plusarg_int("max_cycles", int'(limit)));
  endfunction

  function void extend(longint unsigned cycles);
    limit += cycles;
  endfunction

  function void add_reporter(omr_component c);
    reporters.push_back(c);
  endfunction

  // What the test is waiting for; printed if the watchdog fires.
  function void set_note(string s);
    note = s;
  endfunction

  virtual task run();
    while (vif.cycle < limit) @(posedge vif.clk);
    $display("[%0t] %s: %0d cycles elapsed; waiting for: %s", $time, full_name(), vif.cycle,
             (note == "") ? "-" : note);
    foreach (reporters[i]) reporters[i].report_hang();
    $display("TEST FAILED: watchdog");
    $fatal(1, "watchdog");
  endtask
endclass
