// dma_test: base of the tests. A test sets the environment's knobs in configure() (traffic per
// client, backpressure, memory latency and errors), the common plusargs may override some of
// them, then run() resets the engine, lets body() run (the default waits for the traffic),
// waits until every component is done, and ends with the end-of-test checks, the cover
// counters, the transaction counts and the verdict.
// Plusargs: +n_rd=N (requests per read client), +n_pkt=N (packets per gather stream),
// +n_wr=N (requests per write client), +n_frames=N (frames per scatter port), +max_cycles=N.
class dma_test;
  dma_env env;
  string  name;
  dma_rng rng;
  int     rst_cycles = 8;

  function new(dma_env env, string name);
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    this.env  = env;
    this.name = name;
    rng       = new(seed, {"test_", name});
  endfunction

  // Traffic of every client: n_rd requests per read client, n_pkt packets per gather stream,
  // n_wr requests per write client, n_frames frames per scatter port.
  function void traffic(int n_rd, int n_pkt, int n_wr, int n_frames);
    for (int c = 0; c < NUM_RD; c++) env.rd[c].n_todo = n_rd;
    for (int g = 0; g < 2; g++) env.gat[g].n_todo = n_pkt;
    for (int c = 0; c < 2; c++) env.wr[c].n_todo = n_wr;
    for (int p = 0; p < 2; p++) env.sc[p].n_frames = n_frames;
  endfunction

  // Random ready and idle percentages for every client and the memory model.
  function void random_pressure(dma_rng r);
    for (int c = 0; c < NUM_RD; c++) begin
      env.rd[c].rdy_pct  = r.range(30, 100);
      env.rd[c].idle_pct = r.range(0, 60);
    end
    for (int g = 0; g < 2; g++) begin
      env.gat[g].rdy_pct  = r.range(30, 100);
      env.gat[g].idle_pct = r.range(0, 60);
      env.gat[g].gap_pct  = r.range(0, 40);
    end
    for (int c = 0; c < 2; c++) begin
      env.wr[c].idle_pct    = r.range(0, 60);
      env.wr[c].wd_idle_pct = r.range(0, 50);
    end
    for (int p = 0; p < 2; p++) env.sc[p].idle_pct = r.range(0, 60);
    env.mem.ar_rdy_pct   = r.range(40, 100);
    env.mem.aw_rdy_pct   = r.range(40, 100);
    env.mem.w_rdy_pct    = r.range(40, 100);
    env.mem.r_gap_pct    = r.range(0, 30);
    env.mem.r_switch_pct = r.range(10, 60);
    env.mem.rd_lat_min   = 1;
    env.mem.rd_lat_max   = r.range(20, 200);
    env.mem.wr_lat_min   = 1;
    env.mem.wr_lat_max   = r.range(10, 200);
    env.rxb.rd_rdy_pct   = r.range(40, 100);
    env.rxb.lat_min      = 1;
    env.rxb.lat_max      = r.range(2, 16);
    env.weights          = 20'(r.next());
  endfunction

  // The memory and the clients always ready, fixed latencies, read data in AR order (the
  // throughput tests).
  function void no_pressure(int rd_lat);
    for (int c = 0; c < NUM_RD; c++) begin
      env.rd[c].rdy_pct  = 100;
      env.rd[c].idle_pct = 0;
    end
    for (int g = 0; g < 2; g++) begin
      env.gat[g].rdy_pct  = 100;
      env.gat[g].idle_pct = 0;
      env.gat[g].gap_pct  = 0;
    end
    for (int c = 0; c < 2; c++) begin
      env.wr[c].idle_pct    = 0;
      env.wr[c].wd_idle_pct = 0;
    end
    for (int p = 0; p < 2; p++) env.sc[p].idle_pct = 0;
    env.mem.ar_rdy_pct   = 100;
    env.mem.aw_rdy_pct   = 100;
    env.mem.w_rdy_pct    = 100;
    env.mem.r_gap_pct    = 0;
    env.mem.r_switch_pct = 0;
    env.mem.r_in_order   = 1'b1;
    env.mem.rd_lat_min   = rd_lat;
    env.mem.rd_lat_max   = rd_lat;
    env.mem.wr_lat_min   = 2;
    env.mem.wr_lat_max   = 2;
    env.rxb.rd_rdy_pct   = 100;
    env.rxb.lat_min      = 2;
    env.rxb.lat_max      = 2;
  endfunction

  virtual function void configure();
  endfunction

  function void apply_plusargs();
    int v;
    if ($value$plusargs("n_rd=%d", v)) for (int c = 0; c < NUM_RD; c++) env.rd[c].n_todo = v;
    if ($value$plusargs("n_pkt=%d", v)) for (int g = 0; g < 2; g++) env.gat[g].n_todo = v;
    if ($value$plusargs("n_wr=%d", v)) for (int c = 0; c < 2; c++) env.wr[c].n_todo = v;
    if ($value$plusargs("n_frames=%d", v)) for (int p = 0; p < 2; p++) env.sc[p].n_frames = v;
  endfunction

  virtual task body();
  endtask

  // The test's own end-of-test checks (its scenario's cover points, its measurements).
  virtual function void test_checks();
  endfunction

  task run();
    configure();
    apply_plusargs();
    $display("[cycle 0] test %s, configuration %s (DATA_W %0d, AXI_RD_OUT %0d, AXI_WR_OUT %0d, %s",
             name, CFG_NAME, DATA_W, AXI_RD_OUT, AXI_WR_OUT,
             $sformatf("ROB_BYTES %0d, RXBUF_BYTES %0d), weights %h", ROB_BYTES, RXBUF_BYTES,
                       env.weights));
    env.start(rst_cycles);
    env.wait_cycles(rst_cycles + 1);
    body();
    env.wait_done();
    finish();
  endtask

  function void finish();
    foreach (env.all[i]) env.all[i].end_check();
    env.sb.end_check();
    test_checks();
    env.cov.print();
    $display("[cycle %0d] %s", env.cycle, env.mem.counts());
    $display("[cycle %0d] RX buffer: %0d reads, %0d frames released; scatters accepted %0d",
             env.cycle, env.rxb.n_reads, env.rxb.n_released, env.sc[0].n_sc + env.sc[1].n_sc);
    dma_log::finish("", env.sb.counts(), env.sb.n_txn());
  endfunction
endclass
