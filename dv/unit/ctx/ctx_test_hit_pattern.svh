// ctx_test_hit_pattern: lookups per cycle on all-hit sequences with 40% WRITE whose addresses
// stress the data array's read-write pairing: +pattern=NAME
//   same_line  every client on one qid (each WRITE hit is followed by lookups of its own line);
//   two_lines  two qids of one set (alternating ways of one set);
//   same_way   one qid per set, installed into empty sets, so every hit is in the same way of
//              consecutive sets;
//   same_set   CTX_WAYS qids of one set (every way of the set).
// The qids are installed first; then all six clients issue READ and WRITE (60/40, every write
// mask style) at credit 16 with no idle cycle. Over the window from 100 cycles after the start
// until the first client runs out, accepted lookups per cycle must be at least the target of
// one lookup per cycle on every hit sequence (MEASURE ctx_hit_pattern_lookups_per_cycle), with
// no fill; responses are checked against the model as in every test.
class ctx_test_hit_pattern extends ctx_test;
  function new(ctx_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    int     pool [$];
    string  pat;
    longint rd0;
    real    lpc;
    bit     done;
    pat = "same_line";
    void'($value$plusargs("pattern=%s", pat));
    case (pat)
      "same_line": pool.push_back(cold_qid());
      "two_lines": qids_in_set(rng.range(0, NSETS - 1), 2, pool);
      "same_way":  for (int s = 0; s < NSETS; s++) qids_in_set(s, 1, pool);
      "same_set":  qids_in_set(rng.range(0, NSETS - 1), CTX_WAYS, pool);
      default: begin
        ctx_report::fail($sformatf("unknown +pattern=%s", pat));
        return;
      end
    endcase
    foreach (pool[i]) void'(env.ag[i%NUM_CLIENTS].push(`OMR_CTX_OP_INSTALL, pool[i], rng.line()));
    env.wait_quiet();
    rd0 = env.dram.n_rd;
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      ctx_traffic t;
      t = new_traffic(pool);
      t.set_ops(60, 40, 0, 0, 0, 0);
      t.idle_pct       = 0;
      env.ag[c].tr     = t;
      env.ag[c].credit = 16;
    end
    env.set_random(n);
    env.wait_cycles(100);
    env.meas_cycles  = 0;
    env.meas_accepts = 0;
    env.meas_on      = 1;
    done             = 0;
    while (!done) begin
      env.wait_cycles(1);
      for (int c = 0; c < NUM_CLIENTS; c++) if (env.ag[c].random_left == 0) done = 1;
    end
    env.meas_on = 0;
    env.wait_quiet();
    lpc = (env.meas_cycles == 0) ? 0.0 : real'(env.meas_accepts) / real'(env.meas_cycles);
    $display("MEASURE ctx_hit_pattern_lookups_per_cycle value=%0.4f accepted=%0d cycles=%0d %s",
             lpc, env.meas_accepts, env.meas_cycles,
             $sformatf("pattern=%s qids=%0d target=1.0 (40%% WRITE)", pat, pool.size()));
    ctx_report::check(env.meas_cycles >= 200, $sformatf(
                      "measurement window of %0d cycles is too short", env.meas_cycles));
    ctx_report::check(env.meas_accepts >= env.meas_cycles, $sformatf(
                      "lookups per cycle %0.4f on pattern %s, below the target 1.0", lpc, pat));
    ctx_report::check(env.dram.n_rd == rd0, $sformatf(
                      "%0d fills during the all-hit phase", env.dram.n_rd - rd0));
  endtask
endclass
