// ctx_test_merge: miss merging. Each round takes a cold qid and has every client issue one to
// four READ or WRITE requests to it while its fill is in flight (read latency 250 cycles).
// Besides the generic checks (a second read of a qid while its fill is in flight fails in the
// DRAM model), the round must have issued exactly one DMA read.
class ctx_test_merge extends ctx_test;
  function new(ctx_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    int rounds;
    rounds = plusarg_int("rounds", 60);
    env.cov.require("merge_candidate");
    env.dram.rd_lat_min   = 250;
    env.dram.rd_lat_max   = 250;
    env.dram.rd_ready_pct = 100;
    for (int c = 0; c < NUM_CLIENTS; c++) env.ag[c].credit = 16;
    for (int r = 0; r < rounds; r++) begin
      int     q;
      longint rd0;
      q   = cold_qid();
      rd0 = env.dram.n_rd;
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        int k;
        k = rng.range(1, 4);
        for (int i = 0; i < k; i++) begin
          if (rng.pct(50)) void'(env.ag[c].push(`OMR_CTX_OP_READ, q));
          else void'(env.ag[c].push(`OMR_CTX_OP_WRITE, q, rng.line(), env.ag[c].tr.pick_mask(rng)));
        end
      end
      env.wait_quiet();
      ctx_report::check(
          env.dram.n_rd - rd0 == 1, $sformatf(
          "merge round %0d: qid %0d caused %0d DMA reads, expected one", r, q, env.dram.n_rd - rd0
          ));
    end
  endtask
endclass
