// omr_e2e_cold_key: one QP with a cold key among 16 QPs with hot keys; the hot QPs' gathers
// must not wait for the cold key's walk. Seventeen connections, all SQ completions on A's CQ 0.
// Warm-up: one Write on each of the 16 hot connections (their source keys and contexts are then
// cached), all completed. Then connection 16 registers a new source region (a key no request
// has used) whose key entry A's memory model answers +walk_lat cycles late (default 2,000, an
// address-range latency), posts a one-packet Write from it and rings; right after, every hot
// connection posts +hot_msgs=N one-packet Writes (default 2) and rings. Checked, besides the
// scoreboard's data and CQE checks: the cold Write's doorbell-to-first-TX time is at least the
// walk latency (the walk happened), and every hot Write rung while the walk is pending has its
// doorbell-to-first-TX time below half the walk latency (it did not wait for the walk; the
// bound is the test's, the requirements give none for this case). Printed: MEASURE
// e2e_cold_key_hot_db_to_tx_{mean,max} with the number of hot Writes measured, and the
// requirements' doorbell-to-first-TX figure for comparison (40 cycles plus one memory read,
// stated for one QP with descriptor and context hits).
class omr_e2e_cold_key extends omr_e2e_base;
  localparam int unsigned N_HOT = 16;

  function new(string name, omr_env env);
    super.new(name, env);
  endfunction

  virtual task body();
    omr_cq            cq;
    omr_wqe           w;
    omr_ref_msg       m;
    omr_ref_msg       cold_m;
    omr_ref_msg       hot                                      [$];
    omr_mr            cmr;
    omr_mr            dmr;
    omr_axi_lat_range lr;
    byte unsigned     b                                        [$];
    omr_fw_agent      fa = env.node[0].fw;
    int unsigned      walk_lat = plusarg_int("walk_lat", 2000);
    int unsigned      hot_msgs = plusarg_int("hot_msgs", 2);
    longint unsigned  sum;
    longint unsigned  mx;
    int unsigned      n_win;
    int unsigned      n_slow;
    longint unsigned  ka;
    info($sformatf("cold key among %0d hot QPs, walk latency %0d", N_HOT, walk_lat));
    max_outstanding = 4;
    push_pct        = 0;
    setup_eq();
    for (int i = 0; i < 2; i++) begin
      make_cq(i, 0, 12, 1'b1, cq);
      make_cq(i, 1, 12, 1'b1, cq);
    end
    connect(N_HOT + 1, int'(`OMR_MTU_1024), 1'b0, 0, 1);
    for (int i = 0; i < 2; i++) make_regions(i, 2, 65536, 2, 1 << 20);
    env.enable();
    for (int unsigned c = 0; c < N_HOT; c++) begin
      w = write_wqe(conns[c], 0, 1'b0, rng.range(64, 512), 1, 1'b0);
      post(conns[c], 0, w, 1'b0, m);
      ring(conns[c], 0);
    end
    for (int unsigned c = 0; c < N_HOT; c++) wait_conn_idle(conns[c], 0, "warm-up Writes");
    // The cold key: a new region; its key entry is read late.
    cmr = fa.register_region(
        64'h0000_6600_0000_0000 + 64'(rng.range(
            0, 4095
        )),
        64'(8192),
        pd,
        8'(1 << `OMR_KR_LOCAL_READ)
    );
    fill_random(0, cmr, cmr.va, 8192, b);
    ka      = fa.key_base + 64'(cmr.index) * `OMR_KEY_BYTES;
    lr      = env.node[0].mem.add_lat_range(ka, ka + `OMR_KEY_BYTES, walk_lat, 0);
    w       = new_wqe(`OMR_WOP_WRITE);
    w.flags = 8'(1 << `OMR_WQF_SIGNALED);
    w.raddr = dst_area(1, 256, 1'b0, dmr);
    w.rkey  = dmr.key();
    w.add_sge(cmr.va + 64'(rng.range(0, 4096)), 256, cmr.key());
    post(conns[N_HOT], 0, w, 1'b0, cold_m);
    ring(conns[N_HOT], 0);
    // The hot Writes, rung while the cold key's walk is pending.
    for (int unsigned k = 0; k < hot_msgs; k++) begin
      for (int unsigned c = 0; c < N_HOT; c++) begin
        w = write_wqe(conns[c], 0, 1'b0, rng.range(64, 1024), 1, 1'b0);
        post(conns[c], 0, w, 1'b0, m);
        hot.push_back(m);
        ring(conns[c], 0);
      end
    end
    drain_traffic("cold key");
    finish_e2e();
    sum    = 0;
    mx     = 0;
    n_win  = 0;
    n_slow = 0;
    foreach (hot[i]) begin
      if (hot[i].t_db >= cold_m.t_db && hot[i].t_db < cold_m.t_tx_first &&
          hot[i].t_tx_first != 0) begin
        longint unsigned l = hot[i].t_tx_first - hot[i].t_db;
        n_win++;
        sum += l;
        if (l > mx) mx = l;
        if (2 * l >= 64'(walk_lat)) begin
          n_slow++;
          if (n_slow <= 5)
            error($sformatf(
                  "hot %s: doorbell to first TX %0d cycles, during the walk",
                  hot[i].convert2string(),
                  l
                  ));
        end
      end
    end
    $display("MEASURE e2e_cold_key_hot_db_to_tx_mean %0.1f core_cycles (%0d hot Writes)",
             (n_win == 0) ? 0.0 : real'(sum) / real'(n_win), n_win);
    $display("MEASURE e2e_cold_key_hot_db_to_tx_max %0d core_cycles", mx);
    info($sformatf(
         "cold Write: doorbell to first TX %0d cycles; key-entry reads delayed: %0d",
         cold_m.t_tx_first - cold_m.t_db,
         lr.hits
         ));
    info($sformatf(
         "requirements' doorbell-to-first-TX figure (one QP, hits): 40 + %0d cycles",
         env.node[0].mem.rd_lat
         ));
    void'(check(lr.hits > 0, "the cold key's entry was never read"));
    void'(check(
        cold_m.t_tx_first != 0 && cold_m.t_tx_first - cold_m.t_db >= 64'(walk_lat),
        $sformatf(
            "cold Write sent %0d cycles after its doorbell, before the walk ended",
            cold_m.t_tx_first - cold_m.t_db)
    ));
    void'(check(
        n_win >= N_HOT,
        $sformatf(
            "only %0d hot Writes were rung during the walk (at least %0d needed)", n_win, N_HOT)
    ));
    void'(check(
        n_slow == 0,
        $sformatf(
            "%0d of %0d hot Writes rung during the walk waited half the walk latency or more",
            n_slow,
            n_win)
    ));
  endtask

endclass
