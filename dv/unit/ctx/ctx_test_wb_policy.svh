// ctx_test_wb_policy: which lines are written back, on a quiet cache where no eviction can
// intervene (each round uses its own set, whose other ways hold at most WAYS-1 lines).
// Per round, with q a cold qid:
//  - READ q, FLUSH q: a clean line is not written back (no DMA write);
//  - READ q, WRITE q, FLUSH q: exactly one write-back, and DRAM holds the merged line;
//  - WRITE q, INVAL q: no write-back, and a READ then returns DRAM's value from old_line the
//    WRITE (INVAL drops the cached change);
//  - READ WAYS+1 cold qids of one set: evicting clean lines writes nothing back.
class ctx_test_wb_policy extends ctx_test;
  function new(ctx_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    int rounds;
    rounds = plusarg_int("rounds", (NSETS < 24) ? NSETS : 24);
    for (int c = 0; c < NUM_CLIENTS; c++) env.ag[c].credit = 16;
    for (int r = 0; r < rounds; r++) begin
      int              q;
      int              s;
      int              a;
      longint          wr0;
      bit     [1023:0] old_line;
      int              set_q    [$];
      s = r % NSETS;
      a = rng.range(0, NUM_CLIENTS - 1);
      // Clean line, FLUSH: nothing to write back.
      q = cold_qid(s);
      void'(env.ag[a].push(`OMR_CTX_OP_READ, q));
      env.wait_quiet();
      wr0 = env.dram.n_wr;
      void'(env.ag[(a+1)%NUM_CLIENTS].push(`OMR_CTX_OP_FLUSH, q));
      env.wait_quiet();
      ctx_report::check(env.dram.n_wr == wr0, $sformatf(
                        "FLUSH of clean qid %0d caused %0d DMA writes", q, env.dram.n_wr - wr0));
      // Dirty line, FLUSH: one write-back (the FLUSH response checks DRAM).
      q = cold_qid(s);
      void'(env.ag[a].push(`OMR_CTX_OP_READ, q));
      void'(env.ag[a].push(`OMR_CTX_OP_WRITE, q, rng.line(), env.ag[a].tr.pick_mask(rng)));
      env.wait_quiet();
      wr0 = env.dram.n_wr;
      void'(env.ag[(a+2)%NUM_CLIENTS].push(`OMR_CTX_OP_FLUSH, q));
      env.wait_quiet();
      ctx_report::check(
          env.dram.n_wr == wr0 + 1, $sformatf(
          "FLUSH of dirty qid %0d caused %0d DMA writes, expected one", q, env.dram.n_wr - wr0));
      // Dirty line, INVAL: no write-back, DRAM's older value comes back.
      q        = cold_qid(s);
      old_line = env.dram.peek_line(q);
      wr0      = env.dram.n_wr;
      void'(env.ag[a].push(`OMR_CTX_OP_WRITE, q, rng.line(), env.ag[a].tr.pick_mask(rng)));
      // Same client as the WRITE, so that the INVAL is accepted after it.
      void'(env.ag[a].push(`OMR_CTX_OP_INVAL, q));
      env.wait_quiet();
      env.wait_cycles(200);
      ctx_report::check(
          env.dram.n_wr == wr0, $sformatf(
          "WRITE then INVAL of qid %0d caused %0d DMA writes, expected none", q, env.dram.n_wr - wr0
          ));
      ctx_report::check(env.dram.peek_line(q) == old_line, $sformatf(
                        "DRAM of qid %0d changed after WRITE and INVAL", q));
      // No write-back happened, so DRAM's value is known: narrow the model to it.
      env.sb.line(q).set_known(old_line);
      void'(env.ag[(a+4)%NUM_CLIENTS].push(`OMR_CTX_OP_READ, q));
      env.wait_quiet();
      // Evicting clean lines: no write-back.
      if (r % 4 == 0) begin
        wr0 = env.dram.n_wr;
        set_q.delete();
        for (int i = 0; i <= CTX_WAYS; i++) set_q.push_back(cold_qid(s));
        foreach (set_q[i]) begin
          void'(env.ag[i%NUM_CLIENTS].push(`OMR_CTX_OP_READ, set_q[i]));
          env.wait_quiet();
        end
        ctx_report::check(env.dram.n_wr == wr0, $sformatf(
                          "reading %0d clean qids of set %0d caused %0d DMA writes",
                          CTX_WAYS + 1,
                          s,
                          env.dram.n_wr - wr0
                          ));
        // Leave the set with no line of this round cached.
        foreach (set_q[i]) void'(env.ag[i%NUM_CLIENTS].push(`OMR_CTX_OP_INVAL, set_q[i]));
        env.wait_quiet();
      end
    end
  endtask
endclass
