// ctx_test_wb_race: a context write-back racing a new miss on the same qid (the requirements'
// corner case). WAYS+1 qids of one set are written (dirty) so that each round evicts one; the
// DRAM model completes writes slowly (300..600 cycles) and serves reads fast, and as soon as a
// write-back of qid q is accepted the test requests q again from other clients, after 0 to 40
// cycles. Also each round FLUSHes one qid and reads it back at once from another client.
// The DRAM model fails any read of q before the write-back's completion (stale DRAM); the
// model checks that the data returned is the written-back line.
class ctx_test_wb_race extends ctx_test;
  function new(ctx_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    int q_set  [$];
    int rounds;
    int s;
    rounds = plusarg_int("rounds", 40);
    env.cov.require("race_request_while_writeback_pending");
    env.dram.wr_lat_min    = 300;
    env.dram.wr_lat_max    = 600;
    env.dram.rd_lat_min    = 0;
    env.dram.rd_lat_max    = 20;
    env.dram.rd_ready_pct  = 100;
    env.dram.wr_ready_pct  = 100;
    env.dram.wrd_ready_pct = 100;
    for (int c = 0; c < NUM_CLIENTS; c++) env.ag[c].credit = 16;
    for (int r = 0; r < rounds; r++) begin
      int delay_q[$];
      int wait_q [$];
      int fq;
      int a;
      q_set.delete();
      s = rng.range(0, NSETS - 1);
      qids_in_set(s, CTX_WAYS + 1, q_set);
      env.dram.wb_events.delete();
      foreach (q_set[i]) begin
        void'(env.ag[rng.range(0, NUM_CLIENTS-1)].push(`OMR_CTX_OP_WRITE, q_set[i], rng.line(),
                                                       env.ag[0].tr.pick_mask(rng)));
      end
      // React to write-backs for 1500 cycles.
      for (int t = 0; t < 1500; t++) begin
        env.wait_cycles(1);
        while (env.dram.wb_events.size() > 0) begin
          wait_q.push_back(env.dram.wb_events.pop_front());
          delay_q.push_back(rng.range(0, 40));
        end
        for (int i = wait_q.size() - 1; i >= 0; i--) begin
          if (delay_q[i] == 0) begin
            a = rng.range(0, NUM_CLIENTS - 1);
            void'(env.ag[a].push(`OMR_CTX_OP_READ, wait_q[i]));
            void'(env.ag[(a+1)%NUM_CLIENTS].push(
                `OMR_CTX_OP_WRITE, wait_q[i], rng.line(), env.ag[0].tr.pick_mask(rng)
            ));
            wait_q.delete(i);
            delay_q.delete(i);
          end else begin
            delay_q[i]--;
          end
        end
        if (t == 700) begin
          // FLUSH and an immediate read back from another client.
          fq = q_set[rng.range(0, q_set.size()-1)];
          a  = rng.range(0, NUM_CLIENTS - 1);
          void'(env.ag[a].push(`OMR_CTX_OP_WRITE, fq, rng.line(), env.ag[0].tr.pick_mask(rng)));
          void'(env.ag[a].push(`OMR_CTX_OP_FLUSH, fq));
          void'(env.ag[(a+1)%NUM_CLIENTS].push(`OMR_CTX_OP_READ, fq));
        end
      end
      env.wait_quiet();
    end
  endtask
endclass
