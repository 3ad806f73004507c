// ctx_test_dbg: DBG_WAY on a quiet cache, where every way's content is known. After reset no
// way is valid. After READs of WAYS qids in each of some sets, each of those qids is in
// exactly one way of its set, clean, with the model's data. After WRITEs to half of them,
// those are dirty with the merged data. After FLUSH or INVAL of some, those are in no way;
// after INSTALL they are back, dirty, with the installed data.
class ctx_test_dbg extends ctx_test;
  function new(ctx_env env, string name);
    super.new(env, name);
  endfunction

  // Sweeps every way of the given sets; checks that the valid ways hold exactly the qids of
  // expect_dirty (per set), each once, with the model's data and the dirty flag given.
  task sweep(int sets[$], bit expect_dirty[int]);
    ctx_op ops [$];
    int    seen[int];
    foreach (sets[i]) begin
      for (int w = 0; w < CTX_WAYS; w++) begin
        ops.push_back(env.ag[CL_DBG].push(`OMR_CTX_OP_DBG_WAY, (sets[i] << WAY_W) | w));
      end
    end
    env.wait_quiet();
    if (!dbg_info_defined()) begin
      ctx_report::fail("DBG_WAY info layout not given by the specification: sweep not checked");
      return;
    end
    foreach (ops[i]) begin
      int          owner;
      bit [1023:0] v;
      if (!dbg_info_valid(ops[i].rsp_info)) continue;
      owner = dbg_info_owner(ops[i].rsp_info, ops[i].qid >> WAY_W);
      if (!expect_dirty.exists(owner)) begin
        ctx_report::fail($sformatf("%s: qid %0d is cached, expected not", ops[i].str(), owner));
        continue;
      end
      seen[owner] = seen.exists(owner) ? seen[owner] + 1 : 1;
      ctx_report::check(dbg_info_dirty(ops[i].rsp_info) == expect_dirty[owner], $sformatf(
                        "%s: qid %0d dirty flag %0d, expected %0d",
                        ops[i].str(),
                        owner,
                        dbg_info_dirty(
                            ops[i].rsp_info
                        ),
                        expect_dirty[owner]
                        ));
      if (env.sb.lines[owner].exact(v)) begin
        ctx_report::check(ops[i].rsp_data == v, $sformatf(
                          "%s: data of qid %0d differs from the model", ops[i].str(), owner));
      end
    end
    foreach (expect_dirty[q]) begin
      ctx_report::check(
          seen.exists(q) && seen[q] == 1, $sformatf(
          "qid %0d found in %0d ways of its set, expected one", q, seen.exists(q) ? seen[q] : 0));
    end
  endtask

  virtual task body();
    int sets  [$];
    int qs    [$];
    bit cached[int];
    bit none  [int];
    for (int s = 0; s < NSETS; s++) sets.push_back(s);
    sweep(sets, none);
    sets.delete();
    for (int i = 0; i < 4 && i < NSETS; i++) sets.push_back((i * 5 + 3) % NSETS);
    foreach (sets[i]) qids_in_set(sets[i], CTX_WAYS, qs);
    foreach (qs[i]) begin
      void'(env.ag[i%5].push(`OMR_CTX_OP_READ, qs[i]));
      cached[qs[i]] = 0;
    end
    env.wait_quiet();
    sweep(sets, cached);
    foreach (qs[i]) begin
      if (i % 2 == 0) begin
        void'(env.ag[i%5].push(`OMR_CTX_OP_WRITE, qs[i], rng.line(), rng.bits128()));
        cached[qs[i]] = 1;
      end
    end
    env.wait_quiet();
    sweep(sets, cached);
    foreach (qs[i]) begin
      if (i % 3 == 0) void'(env.ag[i%5].push(`OMR_CTX_OP_FLUSH, qs[i]));
      else if (i % 3 == 1) void'(env.ag[i%5].push(`OMR_CTX_OP_INVAL, qs[i]));
      if (i % 3 != 2) cached.delete(qs[i]);
    end
    env.wait_quiet();
    sweep(sets, cached);
    foreach (qs[i]) begin
      if (i % 3 != 2) begin
        void'(env.ag[i%5].push(`OMR_CTX_OP_INSTALL, qs[i], rng.line()));
        cached[qs[i]] = 1;
      end
    end
    env.wait_quiet();
    sweep(sets, cached);
    // Random traffic with DBG_WAY under it (the scoreboard's DBG_WAY checks).
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      ctx_traffic t;
      t = new_traffic(qs);
      t.set_ops(30, 30, 5, 5, 5, 25);
      env.ag[c].tr = t;
    end
    env.set_random(n / 4);
    env.wait_quiet();
  endtask
endclass
