// ktu_test_nonblock: one QP with a cold key among 16 QPs with hot keys. The hot keys (one per QP,
// at most KEY_ENTRIES - 1 distinct, QPs sharing them round robin) are contiguous regions in
// distinct key cache slots and are first touched on every client; the cold key maps to a slot no
// hot key uses. Then, with every walk taking +walk_lat cycles (default 1000), the cold QP's request
// is issued on client +cold_client (default rpl) while the hot QPs' requests stream on the clients
// of +hot_mask (default every client but the cold one; bit c is client c), half the cycles idle.
// Every hot request offered while the walk is pending must have its result within 64 cycles of
// being offered, a request held back at its port included (twelve times the chapter's five-cycle
// hit latency, far below the walk): a hot request that waited for the walk fails. The hot requests'
// latency during the walk is printed (MEASURE ktu_hot_lat_during_walk_{mean,max}); the cold request
// must take at least the walk latency (it did miss). A second request of the cold QP, to a hot
// key, follows the cold one on the same client: it must not leave before the cold request
// (per-queue order on the gather clients, client order on the placement clients).
class ktu_test_nonblock extends ktu_test;
  localparam int N_HOT_QP = 16;
  localparam int HOT_BOUND = 64;

  function new(string name, ktu_env env);
    super.new(name, env);
  endfunction

  virtual task body();
    ktu_region               hot_key                                                         [$];
    ktu_region               cold;
    ktu_req                  cold_q;
    ktu_req                  cold_next;
    ktu_req                  hots                                                            [$];
    ktu_lat_stat             st = new("hot latency during the walk");
    int unsigned             nh = (N_HOT_QP < KEY_ENTRIES - 1) ? N_HOT_QP : KEY_ENTRIES - 1;
    int unsigned             walk_lat = plusarg_int("walk_lat", 1000);
    int                      cold_client = plusarg_int("cold_client", CL_RPL);
    int unsigned             hot_mask = plusarg_int("hot_mask", 32'hF & ~(1 << cold_client));
    int unsigned             cold_slot;
    int unsigned             n_win;
    int unsigned             n_waited;
    bit          [QID_W-1:0] cold_qp = QID_W'(N_HOT_QP);
    // Hot keys in slots 0 .. nh-1, the cold key in slot nh (direct mapped on the low bits of
    // the key index, key unit chapter, Lookup pipeline).
    for (int i = 0; i < int'(nh); i++) begin
      ktu_region r = new_region(KEY_ENTRIES * rng.range(0, 7) + i, 0, 64'(1 << 20));
      r.rights = 4'hF;
      install(r);
      hot_key.push_back(r);
    end
    cold_slot   = nh;
    cold        = new_region(KEY_ENTRIES * rng.range(0, 7) + int'(cold_slot), 0, 64'(1 << 20));
    cold.rights = 4'hF;
    install(cold);
    env.set_gaps(0, 100);
    env.em.ready_pct = 100;
    env.dram.lat_min = 10;
    env.dram.lat_max = 10;
    // Warm-up: every hot key on every client.
    for (int c = 0; c < NCL; c++) foreach (hot_key[k]) void'(send(in_region(c, hot_key[k], 64)));
    drain("warm-up");
    env.dram.lat_min = walk_lat;
    env.dram.lat_max = walk_lat;
    cold_q           = in_region(cold_client, cold, 256);
    cold_q.qid       = cold_qp;
    void'(send(cold_q));
    cold_next     = in_region(cold_client, hot_key[0], 64);
    cold_next.qid = cold_qp;
    void'(send(cold_next));
    for (int c = 0; c < NCL; c++) env.ag[c].gap_pct = 50;
    for (int i = 0; i < int'(n); i++) begin
      for (int c = 0; c < NCL; c++) begin
        if (hot_mask[c]) begin
          int unsigned qp = rng.range(0, N_HOT_QP - 1);
          ktu_req      q = in_region(c, hot_key[qp%nh], rng.range(1, 512));
          q.qid = QID_W'(qp);
          q.hot = 1'b1;
          void'(send(q));
          hots.push_back(q);
        end
      end
    end
    drain("hot traffic and the cold walk");
    void'(check(
        cold_q.done_cycle - cold_q.acc_cycle >= longint'(walk_lat),
        $sformatf(
            "the cold request took %0d cycles, less than the walk latency %0d (no miss?)",
            cold_q.done_cycle - cold_q.acc_cycle,
            walk_lat)
    ));
    void'(check(
        cold_next.done_cycle > cold_q.done_cycle,
        $sformatf(
            "the cold QP's second request left in cycle %0d, not after its first (cycle %0d)",
            cold_next.done_cycle,
            cold_q.done_cycle)
    ));
    foreach (hots[i]) begin
      if (hots[i].offer_cycle > cold_q.acc_cycle && hots[i].offer_cycle < cold_q.done_cycle) begin
        longint unsigned l = hots[i].done_cycle - hots[i].offer_cycle;
        st.add(l);
        n_win++;
        if (l > longint'(HOT_BOUND)) begin
          n_waited++;
          if (n_waited <= 5) begin
            error($sformatf(
                  "hot %s waited %0d cycles during the cold walk (bound %0d)",
                  hots[i].convert2string(),
                  l,
                  HOT_BOUND
                  ));
          end
        end
      end
    end
    $display("%s; cold request %0d cycles on %s", st.str(), cold_q.done_cycle - cold_q.acc_cycle,
             client_name(cold_client));
    omr_report::measure("ktu_hot_lat_during_walk_mean", st.mean(), "cycles");
    omr_report::measure("ktu_hot_lat_during_walk_max", real'(st.max_v), "cycles");
    void'(check(
        n_win >= 50,
        $sformatf(
            "only %0d hot requests were offered during the walk (at least 50 needed)", n_win)
    ));
    void'(check(
        n_waited == 0,
        $sformatf(
            "%0d of %0d hot requests offered during the walk took more than %0d cycles",
            n_waited,
            n_win,
            HOT_BOUND)
    ));
  endtask
endclass
