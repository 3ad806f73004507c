// ktu_env: the key unit bench's components: a client agent and a result monitor per client,
// the error-report monitor, the register driver, the DRAM model of the key table and page
// lists, the TX buffer credit model, the reference model, the scoreboard and the cycle
// watchdog. idle() says every
// accepted request has all its results and every expected report came.
class ktu_env extends omr_component;
  vif_t              vif;
  virtual omr_clk_if core;
  ktu_ref_model      ref_m;
  ktu_scoreboard     sb;
  ktu_dram_model     dram;
  ktu_client_agent   ag      [      NCL];
  ktu_out_mon        om      [      NCL];
  ktu_err_mon        em;
  ktu_reg_driver     rd;
  ktu_cred_model     cm;
  omr_watchdog       wd;
  longint unsigned   ev_count[`OMR_EV_W];

  function new(string name, vif_t vif, virtual omr_clk_if core);
    super.new(name, null);
    this.vif  = vif;
    this.core = core;
    ref_m     = new();
    sb        = new("sb", this);
    dram      = new("dram", this, vif, core, ref_m);
    for (int c = 0; c < NCL; c++) begin
      ag[c] = new($sformatf("ag_%s", client_name(c)), this, vif, core, c, sb);
      om[c] = new($sformatf("out_%s", client_name(c)), this, vif, core, c, sb);
    end
    em = new("err_mon", this, vif, sb);
    rd = new("reg", this, vif);
    cm = new("cred", this, vif, core);
    ag[CL_GAT].cm = cm;
    wd = new("watchdog", this, core, 2_000_000);
  endfunction

  task start();
    vif.rst           <= 1'b1;
    vif.cfg_key_base  <= ref_m.key_base;
    vif.cfg_key_count <= 24'(ref_m.key_count);
    rd.init();
    fork
      wd.run();
      dram.run();
      em.run();
      cm.run();
      count_events();
      for (int c = 0; c < NCL; c++) begin
        automatic int k = c;
        fork
          ag[k].run();
          om[k].run();
        join_none
      end
    join_none
  endtask

  task count_events();
    forever begin
      @(posedge vif.clk);
      if (vif.rst) continue;
      for (int e = 0; e < `OMR_EV_W; e++) if (vif.ev_pulse[e] === 1'b1) ev_count[e]++;
    end
  endtask

  task reset(int cycles = 16);
    vif.rst <= 1'b1;
    repeat (cycles) @(posedge vif.clk);
    vif.rst <= 1'b0;
    @(posedge vif.clk);
  endtask

  function bit idle();
    if (!sb.empty()) return 1'b0;
    for (int c = 0; c < NCL; c++) if (!ag[c].idle()) return 1'b0;
    return dram.idle();
  endfunction

  // Waits until idle() and then 64 more cycles, in which nothing more may appear.
  task wait_idle(string what);
    wd.set_note(what);
    while (!idle()) @(posedge vif.clk);
    repeat (64) @(posedge vif.clk);
  endtask

  task wait_cycles(int n);
    repeat (n) @(posedge vif.clk);
  endtask

  function void set_gaps(int unsigned req_gap_pct, int unsigned out_ready_pct);
    for (int c = 0; c < NCL; c++) begin
      ag[c].gap_pct   = req_gap_pct;
      om[c].ready_pct = out_ready_pct;
    end
  endfunction

  virtual function void end_check();
    sb.end_check();
    void'(check(
        dram.max_out <= KTU_WALKS,
        $sformatf(
            "%0d walk reads outstanding at once, above KTU_WALKS = %0d", dram.max_out, KTU_WALKS)
    ));
  endfunction
endclass
