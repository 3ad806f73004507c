// ctx_test_one_qid: all six clients on one qid, every operation (READ, WRITE, INSTALL, FLUSH,
// INVAL, and DBG_WAY on any set), random credits and idle cycles. Checks per-qid response
// order across all clients and the merged line after every request.
class ctx_test_one_qid extends ctx_test;
  function new(ctx_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    int pool[$];
    env.cov.require("all_clients_outstanding_on_one_qid");
    pool.push_back(rng.range(0, NUM_QUEUES - 1));
    env.dram.rd_lat_max = 150;
    env.dram.wr_lat_max = 150;
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      ctx_traffic t;
      t = new_traffic(pool);
      t.set_ops(35, 35, 8, 8, 8, 6);
      t.idle_pct       = rng.range(0, 30);
      env.ag[c].tr     = t;
      env.ag[c].credit = rng.range(4, 16);
    end
    $display("one_qid: qid %0d", pool[0]);
    env.set_random(n);
    env.wait_quiet();
  endtask
endclass
