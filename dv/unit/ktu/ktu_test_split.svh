// ktu_test_split: the 4 KB split. Contiguous regions whose physical address has every offset
// within its page class (page aligned, one byte before a boundary, random) and paged regions
// whose base is anywhere in its page; requests on all clients with lengths 1 to 4096 placed so
// that they end exactly at a boundary, cross it by one byte, start one byte before it, start
// at it, or are 4096 bytes at an unaligned address. A contiguous region splits at physical
// 4 KB boundaries, a paged one at virtual ones (the second piece at the next page-list entry).
// Gaps and backpressure as in ktu_test_random.
class ktu_test_split extends ktu_test;
  function new(string name, ktu_env env);
    super.new(name, env);
  endfunction

  virtual task body();
    ktu_region rs[$];
    for (int i = 0; i < 24; i++) begin
      ktu_region r = new_region(-1, i % 2, 64'(rng.range(3, 16) * PAGE_BYTES));
      r.rights = 4'hF;
      if (!r.paged) begin
        case (i % 6)
          0: r.pa = r.pa & ~48'hFFF;
          2: r.pa = (r.pa & ~48'hFFF) | 48'hFFF;
          default: ;
        endcase
      end
      if (i % 4 == 1) r.va = r.va & ~64'hFFF;
      install(r);
      rs.push_back(r);
    end
    env.set_gaps(15, 85);
    env.dram.lat_min = 10;
    env.dram.lat_max = 60;
    for (int i = 0; i < int'(n); i++) begin
      for (int c = 0; c < NCL; c++) begin
        ktu_region          r = rs[rng.range(0, rs.size()-1)];
        ktu_req             q = in_region(c, r, 1);
        bit          [63:0] bnd;
        bit          [63:0] base_page;
        int unsigned        len = rng.chance(30) ? MAX_REQ_LEN : rng.range(1, MAX_REQ_LEN);
        // A boundary in the region's interior, in the region's split space: physical
        // boundaries for contiguous regions (as virtual offsets), virtual ones for paged.
        if (r.paged) begin
          base_page = (r.va & ~64'hFFF) + 64'(PAGE_BYTES * rng.range(1, r.n_pages() - 1));
          bnd       = base_page;
        end else begin
          bit [63:0] first_bnd = 64'(PAGE_BYTES - int'(r.pa % `OMR_ADDR_W'(PAGE_BYTES)));
          bnd = r.va + first_bnd + 64'(PAGE_BYTES * rng.range(0, 1));
        end
        q.len = len;
        case (rng.range(
            0, 4
        ))
          0: q.va = bnd - 64'(len);  // ends at the boundary
          1: q.va = bnd - 64'(len) + 1;  // crosses by one byte
          2: q.va = bnd - 1;  // starts one byte before it
          3: q.va = bnd;  // starts at it
          default: q.va = bnd - 64'(rng.range(1, len));
        endcase
        if (q.va < r.va) q.va = r.va;
        if (q.va + 64'(q.len) > r.va + r.length) q.va = r.va + r.length - 64'(q.len);
        void'(send(q));
      end
    end
  endtask
endclass
