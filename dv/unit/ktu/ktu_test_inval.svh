// ktu_test_inval: re-registration under the invalidate commands (key unit chapter,
// Invalidation and Registers). Each round runs traffic on every client over a set of keys
// (so they are cached), waits until it is done, then changes entries in DRAM and invalidates:
//   round kind 0: new tag, rights, PD or physical address for some keys, INVAL_KEY for each;
//   round kind 1: the same changes, one INVAL_ALL;
//   round kind 2: new physical pages in some paged regions' lists, INVAL_PAGES.
// The next round's traffic (old and new keys) must see only the new entries: a stale cached
// entry or page gives a wrong address or a missed violation. +n=N requests per client per
// round; 6 rounds.
class ktu_test_inval extends ktu_test;
  function new(string name, ktu_env env);
    super.new(name, env);
  endfunction

  task traffic(ktu_region rs[$], int unsigned n_each, bit [31:0] old_keys[$]);
    for (int i = 0; i < int'(n_each); i++) begin
      for (int c = 0; c < NCL; c++) begin
        ktu_req q = in_region(c, rs[rng.range(0, rs.size()-1)]);
        if (old_keys.size() != 0 && rng.chance(15))
          q.key = old_keys[rng.range(0, old_keys.size()-1)];
        void'(send(q));
      end
    end
  endtask

  virtual task body();
    ktu_region          rs                           [$];
    bit          [31:0] old_keys                     [$];
    int unsigned        n_each = (n > 100) ? 100 : n;
    for (int i = 0; i < KEY_ENTRIES / 2; i++) begin
      ktu_region r = new_region();
      r.rights = 4'hF;
      install(r);
      rs.push_back(r);
    end
    env.set_gaps(20, 85);
    env.dram.lat_min = 10;
    env.dram.lat_max = 60;
    for (int round = 0; round < 6; round++) begin
      int kind = round % 3;
      traffic(rs, n_each, old_keys);
      drain($sformatf("inval round %0d traffic", round));
      old_keys.delete();
      foreach (rs[i]) begin
        ktu_region r = rs[i];
        if (!rng.chance(40)) continue;
        if (kind == 2) begin
          if (!r.paged) continue;
          foreach (r.pages[p])
          if (rng.chance(50)) r.pages[p] = `OMR_ADDR_W'(rng.next64()) & 48'h7FFF_FFFF_F000;
        end else begin
          case (rng.range(
              0, 3
          ))
            0: begin
              old_keys.push_back(r.key());
              r.tag = r.tag + 8'(rng.range(1, 255));
            end
            1: r.rights = 4'(rng.range(0, 15));
            2: r.pd = pds[rng.range(0, 3)] ^ 16'(rng.range(0, 1));
            default: begin
              if (r.paged)
                foreach (r.pages[p]) r.pages[p] = `OMR_ADDR_W'(rng.next64()) & 48'h7FFF_FFFF_F000;
              else r.pa = `OMR_ADDR_W'(rng.next64()) & 48'h3FFF_FFFF_FFFF;
            end
          endcase
        end
        env.dram.write_region(r);
        if (kind == 0) env.rd.command(CMD_INVAL_KEY, r.index);
      end
      if (kind == 1) env.rd.command(CMD_INVAL_ALL, 0);
      if (kind == 2) env.rd.command(CMD_INVAL_PAGES, 0);
      env.wait_cycles(8);
    end
    traffic(rs, n_each, old_keys);
  endtask
endclass
