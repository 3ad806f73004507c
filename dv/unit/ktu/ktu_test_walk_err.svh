// ktu_test_walk_err: walk reads answered with an error. A quarter of the key entries and a
// quarter of the paged regions' page lists lie in DRAM error ranges. A request on such a key,
// or on a paged key whose page list errors, is one errored piece with OMR_ERR_KEY_WALK
// (key unit chapter, Checks and syndromes), reported on m_err for the gather clients; the
// error is not cached, so every later request on the key walks and fails again, while
// requests on the other keys pass. Walk latency 10 to 150 cycles; gaps and backpressure as
// in ktu_test_random.
class ktu_test_walk_err extends ktu_test;
  function new(string name, ktu_env env);
    super.new(name, env);
  endfunction

  virtual task body();
    ktu_region rs[$];
    for (int i = 0; i < KEY_ENTRIES; i++) begin
      ktu_region r = new_region();
      r.rights = 4'hF;
      install(r);
      rs.push_back(r);
      if (i % 4 == 0) begin
        ktu_err_range e = new(
            env.ref_m.entry_addr(
                r.index
            ),
            env.ref_m.entry_addr(
                r.index
            ) + `OMR_ADDR_W'(KEY_ENTRY_BYTES)
        );
        env.ref_m.err_ranges.push_back(e);
      end else if (r.paged && i % 4 == 1) begin
        ktu_err_range e = new(r.pa, r.pa + `OMR_ADDR_W'(r.pages.size() * PLE_BYTES));
        env.ref_m.err_ranges.push_back(e);
      end
    end
    env.set_gaps(20, 80);
    env.dram.lat_min = 10;
    env.dram.lat_max = 150;
    for (int i = 0; i < int'(n); i++) begin
      for (int c = 0; c < NCL; c++) begin
        ktu_req q = in_region(c, rs[rng.range(0, rs.size()-1)]);
        void'(send(q));
      end
    end
  endtask
endclass
