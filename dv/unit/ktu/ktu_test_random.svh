// ktu_test_random: mixed hits and misses on all four clients. The key table holds three times
// as many keys as the key cache (a tenth of them not valid), 40% paged; 70% of requests go to a
// hot set of half the cache's size, the rest anywhere, so key and page hits and misses mix. 8%
// of requests are made to violate one check (ktu_test_viol lists the kinds). Random request
// gaps, output ready on 60 to 100% of cycles, error-report ready on 70%, walk latency 20 to
// 200 cycles, walk-request ready on 80%. The gather clients' requests use eight queues, so a
// queue often has several requests outstanding behind a miss and per-queue order is checked.
// Plusargs: +n=N requests per client.
class ktu_test_random extends ktu_test;
  localparam int N_GATHER_QUEUES = 8;

  function new(string name, ktu_env env);
    super.new(name, env);
  endfunction

  // Makes q violate one check chosen at random; returns the kind's name.
  function string spoil(ktu_req q, ktu_region r);
    case (rng.range(
        0, 5
    ))
      0: begin
        q.pd = q.pd ^ 16'(rng.range(1, 65535));
        return "pd";
      end
      1: begin
        q.key[7:0] = q.key[7:0] ^ 8'(rng.range(1, 255));
        return "tag";
      end
      2: begin
        q.key[31:8] = 24'(env.ref_m.key_count + rng.range(0, 1000));
        return "index";
      end
      3: begin
        if (q.len == 0) q.len = 1;
        q.va = r.va + r.length - 64'(q.len) + 64'(rng.range(1, 64));
        return "above";
      end
      4: begin
        if (r.va >= 64'(64)) q.va = r.va - 64'(rng.range(1, 64));
        else q.va = r.va + r.length;
        return "below";
      end
      default: begin
        q.acc = 2'(rng.range(0, 3));
        return "right";
      end
    endcase
  endfunction

  virtual task body();
    ktu_region   hot                      [$];
    ktu_region   all                      [$];
    int unsigned n_keys = 3 * KEY_ENTRIES;
    for (int i = 0; i < n_keys; i++) begin
      ktu_region r = new_region();
      if (rng.chance(10)) r.valid = 1'b0;
      install(r);
      all.push_back(r);
      if (i < KEY_ENTRIES / 2) hot.push_back(r);
    end
    env.dram.lat_min      = 20;
    env.dram.lat_max      = 200;
    env.dram.rd_ready_pct = 80;
    for (int c = 0; c < NCL; c++) begin
      env.ag[c].gap_pct   = rng.range(0, 40);
      env.om[c].ready_pct = rng.range(60, 100);
    end
    for (int i = 0; i < int'(n); i++) begin
      for (int c = 0; c < NCL; c++) begin
        ktu_region r = rng.chance(
            70
        ) ? hot[rng.range(
            0, hot.size()-1
        )] : all[rng.range(
            0, all.size()-1
        )];
        if (c <= CL_RRD && rng.chance(60)) begin
          ktu_region rs[$];
          rs.push_back(r);
          rs.push_back(rng.chance(70) ? hot[rng.range(0, hot.size()-1)] : all[rng.range(
                       0, all.size()-1)]);
          send_packet(c, rs, rng.range(0, N_GATHER_QUEUES - 1));
        end else begin
          ktu_req q = in_region(c, r);
          if (rng.chance(8)) void'(spoil(q, r));
          if (c <= CL_RRD && rng.chance(4)) q.len = 0;
          if (c <= CL_RRD) q.qid = QID_W'(rng.range(0, N_GATHER_QUEUES - 1));
          void'(send(q));
        end
      end
    end
  endtask
endclass
