// ctx_env: the bench's components and its cycle loop. Each cycle, at the falling clock edge,
// every component drives its outputs for the coming rising edge; four time units later (all
// inputs and the DUT's combinational outputs settled) every component samples the transfers
// that the rising edge makes. Reset is driven from here. The cycle watchdog fails the test with
// `TEST FAILED: watchdog` and $fatal when the cycle limit is reached or when requests or DMA
// transfers are outstanding and nothing has moved for idle_limit cycles.
class ctx_env;
  virtual omr_ctx_misc_if        mvif;
  ctx_client_agent               ag                   [NUM_CLIENTS];
  ctx_dram_model                 dram;
  ctx_scoreboard                 sb;
  ctx_cover                      cov;
  bit                     [63:0] seed;

  longint                        cycle;
  longint                        max_cycles;
  int                            idle_limit;
  longint                        last_progress;
  int                            reset_left;
  bit                            in_reset;
  // Measurement window: cycles and accepted requests while meas_on
  bit                            meas_on;
  longint                        meas_cycles;
  longint                        meas_accepts;
  longint                        ev_count             [       EV_W];
  longint                        n_err_reports;
  longint                        n_full_credit_cycles;

  function new(bit [63:0] seed);
    ctx_rng r;
    this.seed = seed;
    cov       = new();
    sb        = new(cov);
    dram      = new(rng_for(100), rng_for(101), cov);
    dram.sb   = sb;
    sb.dram   = dram;
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      ag[c] = new(c, rng_for(c + 1), sb);
    end
    max_cycles = 2000000;
    idle_limit = 20000;
  endfunction

  function ctx_rng rng_for(int stream);
    ctx_rng r;
    r = new(seed, 64'(stream));
    return r;
  endfunction

  function void set_vifs(virtual omr_ctx_misc_if m, virtual omr_ctx_dma_if d,
                         virtual omr_ctx_client_if c0, virtual omr_ctx_client_if c1,
                         virtual omr_ctx_client_if c2, virtual omr_ctx_client_if c3,
                         virtual omr_ctx_client_if c4, virtual omr_ctx_client_if c5);
    mvif      = m;
    dram.vif  = d;
    ag[0].vif = c0;
    ag[1].vif = c1;
    ag[2].vif = c2;
    ag[3].vif = c3;
    ag[4].vif = c4;
    ag[5].vif = c5;
  endfunction

  task start();
    mvif.rst          = 1'b1;
    mvif.cfg_ctx_base = dram.base;
    fork
      forever begin
        @(negedge mvif.clk);
        drive_all();
        #4;
        sample_all();
      end
    join_none
  endtask

  function void drive_all();
    if (reset_left > 0) begin
      if (!in_reset) begin
        // Reset under traffic: in-flight transfers are dropped, then the model is resynced.
        if (sb.n_pending() > 0 || !dram.idle()) cov.hit("reset_with_traffic_outstanding");
        for (int c = 0; c < NUM_CLIENTS; c++) ag[c].reset();
        dram.reset();
        sb.on_reset();
      end
      in_reset = 1;
      reset_left--;
    end else begin
      in_reset = 0;
    end
    mvif.rst          = in_reset;
    mvif.cfg_ctx_base = dram.base;
    for (int c = 0; c < NUM_CLIENTS; c++) ag[c].drive(in_reset);
    dram.drive(cycle, in_reset);
  endfunction

  function void sample_all();
    bit moved;
    int n_acc;
    int n_full;
    cycle++;
    ctx_report::cycle = cycle;
    if (in_reset) begin
      last_progress = cycle;
      return;
    end
    moved = 0;
    n_acc = 0;
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      if (ag[c].sample_req(cycle)) begin
        moved = 1;
        n_acc++;
      end
    end
    if (n_acc > 1) cov.hit("cycles_with_several_acceptances");
    for (int c = 0; c < NUM_CLIENTS; c++) if (ag[c].sample_rsp(cycle)) moved = 1;
    if (dram.vif.rd_valid && dram.vif.rd_ready) moved = 1;
    if (dram.rdr_presenting && dram.vif.rdr_ready) moved = 1;
    if (dram.vif.wr_valid && dram.vif.wr_ready) moved = 1;
    if (dram.vif.wrd_valid && dram.vif.wrd_ready) moved = 1;
    if (dram.wrc_pulse) moved = 1;
    dram.sample(cycle);
    if (mvif.err_valid === 1'b1) begin
      n_err_reports++;
      sb.on_err_report(mvif.err_code, int'(mvif.err_qid), cycle);
    end
    for (int e = 0; e < EV_W; e++) if (mvif.ev_pulse[e] === 1'b1) ev_count[e]++;
    sb.check_deadlines(cycle);
    n_full = 0;
    for (int c = 0; c < NUM_CLIENTS; c++) if (ag[c].n_out == ag[c].credit) n_full++;
    if (n_full == NUM_CLIENTS) begin
      n_full_credit_cycles++;
      cov.hit("all_clients_at_full_credit");
    end
    if (meas_on) begin
      meas_cycles++;
      meas_accepts += longint'(n_acc);
    end
    if (moved) last_progress = cycle;
    watchdog();
  endfunction

  function bit busy();
    for (int c = 0; c < NUM_CLIENTS; c++) if (ag[c].n_out > 0 || ag[c].cur != null) return 1;
    return !dram.idle();
  endfunction

  function void watchdog();
    if (cycle >= max_cycles) begin
      $display("TEST FAILED: watchdog: cycle limit %0d reached", max_cycles);
      dump_state();
      $fatal(1, "watchdog");
    end
    if (busy() && cycle - last_progress > longint'(idle_limit)) begin
      $display("TEST FAILED: watchdog: no transfer for %0d cycles with work outstanding",
               idle_limit);
      dump_state();
      $fatal(1, "watchdog");
    end
    if (ctx_report::stop_req) begin
      $display("TEST FAILED: stopped after %0d check failures", ctx_report::n_errors);
      $fatal(1, "too many failures");
    end
  endfunction

  function void dump_state();
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      $display("  client %s: outstanding %0d, presenting %0d", client_name(c), ag[c].n_out,
               ag[c].cur != null);
    end
    $display("  dram: reads queued %0d, writes awaiting data %0d, awaiting completion %0d",
             dram.rq.size(), dram.wq_data.size(), dram.wq_cpl.size());
    foreach (sb.pend[q]) begin
      if (sb.pend[q].size() > 0) $display("  oldest outstanding: %s", sb.pend[q][0].str());
    end
  endfunction

  function bit all_idle();
    for (int c = 0; c < NUM_CLIENTS; c++) if (!ag[c].idle()) return 0;
    return dram.idle();
  endfunction

  task wait_cycles(int n);
    repeat (n) @(negedge mvif.clk);
  endtask

  // Waits until every client has issued everything and has every response, and DRAM is idle.
  task wait_quiet();
    do @(negedge mvif.clk); while (!all_idle() || reset_left > 0 || in_reset);
    wait_cycles(4);
  endtask

  task apply_reset(int n);
    reset_left = n;
    wait_cycles(n + 1);
  endtask

  function void set_all_traffic(ctx_traffic t);
    for (int c = 0; c < NUM_CLIENTS; c++) ag[c].tr = t;
  endfunction

  function void set_random(int n_each);
    for (int c = 0; c < NUM_CLIENTS; c++) ag[c].random_left = n_each;
  endfunction

  function void set_credits(int lo, int hi, ctx_rng r);
    for (int c = 0; c < NUM_CLIENTS; c++) ag[c].credit = r.range(lo, hi);
  endfunction
endclass
