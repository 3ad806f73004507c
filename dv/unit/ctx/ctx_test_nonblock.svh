// ctx_test_nonblock: a miss blocks only its own qid (specification, Context cache). Memory read
// latency is fixed at 300 cycles. Each round:
//  - a READ of cold qid B, then, once B is accepted, eight READs of installed qid A of another
//    set: every A response must come before B's;
//  - READs of cold B1 then cold B2 of one set (B2 waits: one fill per set), then of cold C of
//    another set: C's response must come before B2's (the conflicting miss does not block
//    other sets).
class ctx_test_nonblock extends ctx_test;
  function new(ctx_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    int rounds;
    // Five cold qids a round, two of them in one set: boot-25g has 68 qids, about 8 per set.
    rounds = plusarg_int("rounds", (NUM_QUEUES / 10 < 20) ? NUM_QUEUES / 10 : 20);
    env.cov.require("set_conflict_candidate");
    env.dram.rd_lat_min   = 300;
    env.dram.rd_lat_max   = 300;
    env.dram.rd_ready_pct = 100;
    env.dram.beat_gap_pct = 0;
    for (int c = 0; c < NUM_CLIENTS; c++) env.ag[c].credit = 16;
    for (int r = 0; r < rounds; r++) begin
      int    a;
      int    b;
      int    b1;
      int    b2;
      int    c;
      ctx_op ob;
      ctx_op ob1;
      ctx_op ob2;
      ctx_op oc;
      ctx_op oa  [$];
      a = cold_qid();
      void'(env.ag[0].push(`OMR_CTX_OP_INSTALL, a, rng.line()));
      env.wait_quiet();
      b  = cold_qid(-1, a % NSETS);
      ob = env.ag[1].push(`OMR_CTX_OP_READ, b);
      wait_accepted(ob);
      for (int i = 0; i < 8; i++) oa.push_back(env.ag[2+i%4].push(`OMR_CTX_OP_READ, a));
      env.wait_quiet();
      foreach (oa[i]) begin
        ctx_report::check(oa[i].rsp_cycle < ob.rsp_cycle, $sformatf(
                          "hit %s answered in cycle %0d, after the earlier miss %s (cycle %0d)",
                          oa[i].str(),
                          oa[i].rsp_cycle,
                          ob.str(),
                          ob.rsp_cycle
                          ));
      end
      b1  = cold_qid();
      b2  = cold_qid(b1 % NSETS);
      c   = cold_qid(-1, b1 % NSETS);
      ob1 = env.ag[1].push(`OMR_CTX_OP_READ, b1);
      wait_accepted(ob1);
      ob2 = env.ag[2].push(`OMR_CTX_OP_READ, b2);
      wait_accepted(ob2);
      oc = env.ag[3].push(`OMR_CTX_OP_READ, c);
      env.wait_quiet();
      ctx_report::check(oc.rsp_cycle < ob2.rsp_cycle, {
                        $sformatf(
                            "miss %s of another set answered in cycle %0d, ", oc.str(), oc.rsp_cycle
                        ),
                        $sformatf("after %s (cycle %0d), ", ob2.str(), ob2.rsp_cycle),
                        $sformatf(
                            "which waited for the fill of %s (answered in cycle %0d)",
                            ob1.str(),
                            ob1.rsp_cycle
                        )
                        });
    end
  endtask
endclass
