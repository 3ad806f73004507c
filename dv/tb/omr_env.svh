// omr_env: the top-level environment: two instances (node[0] "A", node[1] "B") joined by the
// link model, the cycle watchdog, and the pcap dumps. Build order: new(), set_node_vifs() for
// both instances, set_clk_vifs(), build(); then a test calls start(), reset(), bring_up(),
// ..., finish(). Extensions (reference model, scoreboards, coverage) are omr_components handed
// to add_extension() before start(): they are started with the environment and their
// end_check() runs in finish(); they reach traffic through the publishers of the models:
//   node[i].mem.rd_pub / wr_pub   AXI4 bursts of instance i (omr_axi_burst)
//   node[i].mac.tx_pub / rx_pub   frames sent and received by instance i (omr_frame)
//   link.ev_pub                   what the link did with every frame (omr_link_event)
// Plusargs: +link_drop_pm, +link_dup_pm, +link_reorder_pm, +link_corrupt_pm (per mille, default
// 0), +mem_rd_lat, +mem_wr_lat (memory model latencies of both instances, core_clk cycles),
// +max_cycles=N (watchdog, core_clk cycles), +pcap_dir=DIR (default build/test/pcap),
// +pcap_prefix=P (default <config>_<test>_s<seed>), +pcap_check=0 to skip the Python check of
// the dumps at the end (it then counts as a failed check: the check could not run).
class omr_env extends omr_component;
  omr_node                       node           [2];
  omr_link_model                 link;
  omr_watchdog                   wd;
  omr_component                  extensions     [$];
  virtual omr_clk_if             core;
  virtual omr_clk_if             macc;
  string                         test_name;
  string                         pcap_dir;
  string                         pcap_prefix;
  longint unsigned               watchdog_cycles     = 400000;
  protected omr_axi_mem::vif_t   axi_vif        [2];
  protected virtual omr_axil_if  axil_vif       [2];
  protected omr_mac_model::vif_t tx_vif         [2];
  protected omr_mac_model::vif_t rx_vif         [2];
  protected virtual omr_rst_if   rst_vif        [2];

  function new(string name = "env");
    super.new(name, null);
  endfunction

  function void set_node_vifs(int i, omr_axi_mem::vif_t axi, virtual omr_axil_if axil,
                              omr_mac_model::vif_t tx, omr_mac_model::vif_t rx,
                              virtual omr_rst_if rst);
    axi_vif[i]  = axi;
    axil_vif[i] = axil;
    tx_vif[i]   = tx;
    rx_vif[i]   = rx;
    rst_vif[i]  = rst;
  endfunction

  function void set_clk_vifs(virtual omr_clk_if core, virtual omr_clk_if macc);
    this.core = core;
    this.macc = macc;
  endfunction

  function void build(string test_name);
    this.test_name = test_name;
    for (int i = 0; i < 2; i++)
    node[i] = new(
        $sformatf(
            "node%s", (i == 0) ? "A" : "B"
        ),
        this,
        i,
        axi_vif[i],
        axil_vif[i],
        tx_vif[i],
        rx_vif[i],
        rst_vif[i],
        core
    );
    link            = new("link", this, node[0].mac, node[1].mac);
    link.drop_pm    = plusarg_int("link_drop_pm", 0);
    link.dup_pm     = plusarg_int("link_dup_pm", 0);
    link.reorder_pm = plusarg_int("link_reorder_pm", 0);
    link.corrupt_pm = plusarg_int("link_corrupt_pm", 0);
    for (int i = 0; i < 2; i++) begin
      node[i].mem.rd_lat = plusarg_int("mem_rd_lat", int'(node[i].mem.rd_lat));
      node[i].mem.wr_lat = plusarg_int("mem_wr_lat", int'(node[i].mem.wr_lat));
    end
    wd = new("watchdog", this, core, watchdog_cycles);
    pcap_dir = plusarg_str("pcap_dir", "build/test/pcap");
    pcap_prefix = plusarg_str("pcap_prefix", $sformatf("%s_%s_s%0d", omr_tb_cfg_pkg::CFG_NAME,
                                                       test_name, omr_seed::get()));
  endfunction

  function void add_extension(omr_component c);
    extensions.push_back(c);
  endfunction

  // Starts every component; returns at once.
  task start();
    void'($system({"mkdir -p ", pcap_dir}));
    for (int i = 0; i < 2; i++)
      node[i].open_pcap($sformatf("%s/%s_%s.pcap", pcap_dir, pcap_prefix, node[i].label));
    info($sformatf(
         "configuration %s, test %s, seed %0d", omr_tb_cfg_pkg::CFG_NAME, test_name, omr_seed::get()
         ));
    fork
      node[0].run();
      node[1].run();
      link.run();
      wd.run();
    join_none
    foreach (extensions[i]) begin
      automatic int k = i;
      fork
        extensions[k].run();
      join_none
    end
  endtask

  task reset();
    fork
      node[0].reset();
      node[1].reset();
    join
  endtask

  // Bring-up steps 1 and 2 on both instances, in parallel.
  task bring_up();
    fork
      node[0].fw.bring_up();
      node[1].fw.bring_up();
    join
  endtask

  task enable();
    node[0].fw.enable();
    node[1].fw.enable();
  endtask

  task wait_core(int unsigned n);
    repeat (n) @(posedge core.clk);
  endtask

  // Waits until no frame is in flight on either MAC port for 200 core_clk cycles, at most
  // `limit` cycles, so that end-of-test checks see finished frames only.
  task drain(int unsigned limit = 20000);
    int unsigned quiet = 0;
    for (int unsigned n = 0; n < limit && quiet < 200; n++) begin
      @(posedge core.clk);
      if (node[0].mac.tx_in_frame || node[1].mac.tx_in_frame || !node[0].mac.rx_idle() ||
          !node[1].mac.rx_idle())
        quiet = 0;
      else quiet++;
    end
  endtask

  // Runs the Python check of the dumps (dv/py/test_tx_pcap.py) on this run's files; a check
  // that cannot run (no python, no scapy) fails.
  function void check_pcaps();
    string cmd;
    int    rc;
    if (plusarg_int("pcap_check", 1) == 0) begin
      void'(check(1'b0, "pcap check skipped by +pcap_check=0"));
      return;
    end
    cmd = $sformatf("python3 dv/py/test_tx_pcap.py %s %s", node[0].pcap_path, node[1].pcap_path);
    info({"running ", cmd});
    rc = $system(cmd);
    void'(check(rc == 0, $sformatf("pcap check of the TX dumps failed (exit %0d): %s", rc, cmd)));
  endfunction

  // End of test: every component's end_check, the pcap check, then the verdict.
  function void finish();
    node[0].end_check();
    node[1].end_check();
    link.end_check();
    foreach (extensions[i]) extensions[i].end_check();
    check_pcaps();
    omr_report::finish();
  endfunction
endclass
