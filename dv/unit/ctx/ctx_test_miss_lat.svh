// ctx_test_miss_lat: miss-to-response latency with a fixed memory read latency (+mem_lat=N,
// default 200 cycles, counted from read acceptance to the first data beat; DMA always ready).
// Serial: one READ of a cold qid at a time. Loaded: all six clients at credit 16, READs of
// distinct cold qids. A miss response earlier than the memory latency after its request fails
// (it cannot have waited for its fill).
class ctx_test_miss_lat extends ctx_test;
  function new(ctx_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    int          lat;
    int          k;
    int          n_load;
    ctx_op       ops    [$];
    ctx_lat_stat serial;
    ctx_lat_stat loaded;
    lat = plusarg_int("mem_lat", 200);
    // Cold qids: k serial, then n_load loaded (boot-25g has 68 qids in all).
    k = plusarg_int("misses", (NUM_QUEUES / 3 < 48) ? NUM_QUEUES / 3 : 48);
    n_load = (NUM_QUEUES / 2 < 16 * NUM_CLIENTS) ? NUM_QUEUES / 2 : 16 * NUM_CLIENTS;
    serial = new("miss_latency_serial_cycles");
    loaded = new("miss_latency_loaded_cycles");
    env.dram.rd_lat_min = lat;
    env.dram.rd_lat_max = lat;
    env.dram.wr_lat_min = 50;
    env.dram.wr_lat_max = 50;
    env.dram.rd_ready_pct = 100;
    env.dram.wr_ready_pct = 100;
    env.dram.wrd_ready_pct = 100;
    env.dram.beat_gap_pct = 0;
    for (int c = 0; c < NUM_CLIENTS; c++) env.ag[c].credit = 16;
    for (int i = 0; i < k; i++) begin
      ctx_op o;
      o = env.ag[i%NUM_CLIENTS].push(`OMR_CTX_OP_READ, cold_qid());
      env.wait_quiet();
      serial.add(o.rsp_cycle - o.acc_cycle);
      ctx_report::check(o.rsp_cycle - o.acc_cycle > longint'(lat), $sformatf(
                        "%s answered %0d cycles after its request, memory latency is %0d",
                        o.str(),
                        o.rsp_cycle - o.acc_cycle,
                        lat
                        ));
    end
    for (int i = 0; i < n_load; i++) begin
      ops.push_back(env.ag[i%NUM_CLIENTS].push(`OMR_CTX_OP_READ, cold_qid()));
    end
    env.wait_quiet();
    foreach (ops[i]) loaded.add(ops[i].rsp_cycle - ops[i].acc_cycle);
    serial.print($sformatf("mem_read_latency=%0d", lat));
    loaded.print($sformatf("mem_read_latency=%0d clients=6 credit=16", lat));
  endtask
endclass
