// ctx_test: base of the context cache tests. run() starts the environment, resets the DUT,
// runs the test's body(), then drains: every qid the test touched is flushed (each FLUSH
// response compares DRAM with the model) and read back (each READ is a fill compared with the
// model), and the end-of-test checks run. TEST PASSED is printed only when no check failed and
// a nonzero number of responses was checked.
class ctx_test;
  ctx_env env;
  ctx_rng rng;
  string  name;
  int     n;  // random requests per client, from +n=
  bit     do_drain;
  bit     handed_out[int];  // qids returned by cold_qid

  function new(ctx_env env, string name);
    this.env  = env;
    this.name = name;
    rng       = env.rng_for(200);
    n         = plusarg_int("n", 1500);
    do_drain  = 1;
  endfunction

  static function int plusarg_int(string key, int def);
    int v;
    if ($value$plusargs({key, "=%d"}, v)) return v;
    return def;
  endfunction

  virtual task body();
  endtask

  task run();
    int base_off;
    // DRAM base: 4 KB aligned, plus a random multiple of 128 bytes, or any byte offset with
    // +base_unaligned=1 (the interface states no alignment of ctx_base).
    base_off = (plusarg_int("base_unaligned", 0) != 0) ? rng.range(1, 4095) :
        128 * rng.range(0, 31);
    env.dram.base = 48'(rng.next64()) & 48'h3FFF_FFFF_F000;
    env.dram.base = env.dram.base + 48'(base_off);
    env.max_cycles = longint'(plusarg_int("max_cycles", 3000000));
    $display("TEST %s config %s seed %0d ctx_base %h", name, CFG_NAME, env.seed, env.dram.base);
    env.start();
    env.apply_reset(10);
    body();
    env.wait_quiet();
    if (do_drain) drain();
    finish();
  endtask

  // Flushes, then reads, every qid the model holds.
  task drain();
    int c;
    c = 0;
    for (int c2 = 0; c2 < NUM_CLIENTS; c2++) env.ag[c2].credit = 16;
    foreach (env.sb.lines[q]) begin
      void'(env.ag[c].push(`OMR_CTX_OP_FLUSH, q));
      c = (c + 1) % NUM_CLIENTS;
    end
    env.wait_quiet();
    foreach (env.sb.lines[q]) begin
      void'(env.ag[c].push(`OMR_CTX_OP_READ, q));
      c = (c + 1) % NUM_CLIENTS;
    end
    env.wait_quiet();
  endtask

  function void finish();
    string evs;
    env.sb.final_check();
    env.cov.check_required();
    env.cov.report();
    env.sb.lat_hit.print();
    env.sb.lat_miss.print();
    evs = "";
    for (int e = 0; e < EV_W; e++) evs = {evs, $sformatf(" ev%0d=%0d", e, env.ev_count[e])};
    $display("EVENTS%s", evs);
    $display("%s%s%s%s", $sformatf("RESULT test=%s config=%s seed=%0d cycles=%0d requests=%0d ",
                                   name, CFG_NAME, env.seed, env.cycle, env.sb.n_acc),
             $sformatf("responses=%0d data_checked=%0d rsp_err=%0d dbg=%0d ", env.sb.n_rsp,
                       env.sb.n_data_checked, env.sb.n_err_rsp, env.sb.n_dbg),
             $sformatf("dma_reads=%0d dma_writes=%0d dma_read_errors=%0d dma_write_errors=%0d ",
                       env.dram.n_rd, env.dram.n_wr, env.dram.n_rd_err, env.dram.n_wr_err),
             $sformatf("err_reports=%0d max_reads_out=%0d failures=%0d", env.n_err_reports,
                       env.dram.max_rd_out, ctx_report::n_errors));
    check_events();
    if (env.sb.n_rsp == 0) ctx_report::fail("no response was checked");
    if (env.sb.n_data_checked == 0) ctx_report::fail("no response data was checked");
    if (ctx_report::n_errors == 0) begin
      $display("TEST PASSED: %0d responses checked, %0d with data", env.sb.n_rsp,
               env.sb.n_data_checked);
      $finish;
    end else begin
      $display("TEST FAILED: %0d check failures", ctx_report::n_errors);
      $fatal(1, "test failed");
    end
  endfunction

  // Event counts the bench knows exactly: one write-back event per DMA write, one fill-error
  // event per failed fill, one write-back-error event per failed write-back, one debug-read
  // event per DBG_WAY. Not checked in a test with a reset under traffic (events of requests
  // the reset dropped are undefined).
  function void check_events();
    if (!ev_order_defined()) begin
      $display("note: ev_pulse bit order not given by the specification: counts not checked");
      return;
    end
    if (env.cov.get("reset_with_traffic_outstanding") > 0) begin
      $display("note: reset under traffic: ev_pulse counts not checked");
      return;
    end
    ctx_report::check(
        env.ev_count[EV_WRITE_BACK] == env.dram.n_wr, $sformatf(
        "%0d write-back events, %0d DMA writes", env.ev_count[EV_WRITE_BACK], env.dram.n_wr));
    ctx_report::check(
        env.ev_count[EV_FILL_ERROR] == env.dram.n_rd_err, $sformatf(
        "%0d fill-error events, %0d failed fills", env.ev_count[EV_FILL_ERROR], env.dram.n_rd_err));
    ctx_report::check(env.ev_count[EV_WB_ERROR] == env.dram.n_wr_err, $sformatf(
                      "%0d write-back-error events, %0d failed write-backs",
                      env.ev_count[EV_WB_ERROR],
                      env.dram.n_wr_err
                      ));
    ctx_report::check(
        env.ev_count[EV_DEBUG_READ] == env.sb.n_dbg, $sformatf(
        "%0d debug-read events, %0d DBG_WAY requests", env.ev_count[EV_DEBUG_READ], env.sb.n_dbg));
  endfunction

  // ---------------------------------------------------------------------------------------
  // Qid choice
  // ---------------------------------------------------------------------------------------
  // n distinct qids of set s (qid mod NSETS == s), in random order of their tag part.
  function void qids_in_set(int s, int n, ref int out[$]);
    int tags;
    int t0;
    tags = (NUM_QUEUES - s + NSETS - 1) / NSETS;
    t0   = rng.range(0, tags - 1);
    for (int i = 0; i < n && i < tags; i++) out.push_back(s + NSETS * ((t0 + i) % tags));
  endfunction

  // n distinct random qids.
  function void random_qids(int n, ref int out[$]);
    bit used[int];
    if (n > NUM_QUEUES) n = NUM_QUEUES;
    while (out.size() < n) begin
      int q;
      q = rng.range(0, NUM_QUEUES - 1);
      if (!used.exists(q)) begin
        used[q] = 1;
        out.push_back(q);
      end
    end
  endfunction

  // A qid the model has never seen and no earlier call returned, optionally in a given set
  // (-1: any set) or outside one.
  function int cold_qid(int s = -1, int avoid_set = -1);
    for (int i = 0; i < 100000; i++) begin
      int q;
      q = rng.range(0, NUM_QUEUES - 1);
      if (s >= 0) q = s + NSETS * (q / NSETS);
      if (q >= NUM_QUEUES) continue;
      if (avoid_set >= 0 && q % NSETS == avoid_set) continue;
      if (!env.sb.lines.exists(q) && !handed_out.exists(q)) begin
        handed_out[q] = 1;
        return q;
      end
    end
    ctx_report::fail("no cold qid left");
    return 0;
  endfunction

  function ctx_traffic new_traffic(int qids[$]);
    ctx_traffic t;
    t      = new();
    t.qids = qids;
    return t;
  endfunction

  task wait_accepted(ctx_op o);
    while (o.acc_cycle == 0) env.wait_cycles(1);
  endtask
endclass
