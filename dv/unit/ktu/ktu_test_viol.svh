// ktu_test_viol: every violation the key unit chapter lists (Checks and syndromes), on every
// client, each between valid requests of the same client: key index not below KEY_COUNT,
// entry never written, entry not valid, key tag mismatch, PD mismatch, each right missing
// (local read on gat, remote read on rrd, each of the four accesses on rpl and rtx), range
// starting below the base, ending past base + length, one byte past the end, and a request
// that exactly fills the region (no violation). Each errored request is one piece covering
// it, err set and address zero; the placement clients get OMR_ERR_LOC_PROT for local and
// OMR_ERR_REM_ACC for remote accesses, the gather clients a report on m_err. Zero-length
// requests with bad keys pass unchecked. Gaps and backpressure as in ktu_test_random.
class ktu_test_viol extends ktu_test;
  function new(string name, ktu_env env);
    super.new(name, env);
  endfunction

  virtual task body();
    ktu_region   good      [$];
    ktu_region   bad_valid;
    int unsigned unwritten;
    for (int i = 0; i < 8; i++) begin
      ktu_region r = new_region(-1, -1, 64'(rng.range(8192, 1 << 20)));
      install(r);
      good.push_back(r);
    end
    bad_valid       = new_region();
    bad_valid.valid = 1'b0;
    install(bad_valid);
    unwritten = free_index();
    env.set_gaps(20, 80);
    env.dram.lat_min = 10;
    env.dram.lat_max = 80;
    repeat (int'(n) / 16 + 1) begin
      for (int c = 0; c < NCL; c++) begin
        for (int kind = 0; kind < 14; kind++) begin
          ktu_region r = good[rng.range(0, good.size()-1)];
          ktu_req    q = in_region(c, r, rng.range(1, MAX_REQ_LEN));
          ktu_req    v;
          case (kind)
            0:       q.key[31:8] = 24'(env.ref_m.key_count + rng.range(0, 100000));
            1:       q.key = {unwritten[23:0], rng.next_byte()};
            2: begin
              q.key = bad_valid.key();
              q.pd  = bad_valid.pd;
            end
            3:       q.key[7:0] = q.key[7:0] ^ 8'(rng.range(1, 255));
            4:       q.pd = q.pd ^ 16'(1 << rng.range(0, 15));
            5: begin
              // A region missing exactly the right the access needs.
              ktu_region rr = new_region(-1, int'(r.paged), r.length);
              q         = in_region(c, rr, rng.range(1, MAX_REQ_LEN));
              rr.rights = 4'hF ^ (4'b1 << ktu_ref_model::right_of(c, q.acc));
              install(rr);
            end
            6:       q.va = r.va - 64'(rng.range(1, 4096));
            7:       q.va = r.va + r.length - 64'(q.len) + 64'(rng.range(1, 4096));
            8:       q.va = r.va + r.length - 64'(q.len) + 64'd1;
            9: begin
              q.len = (r.length >= 64'(MAX_REQ_LEN)) ? MAX_REQ_LEN : int'(r.length);
              q.va  = r.va + r.length - 64'(q.len);
            end
            10: begin
              q.len      = 0;
              q.key[7:0] = q.key[7:0] ^ 8'h5A;
            end
            default: ;
          endcase
          if (kind >= 11 && c >= CL_RPL) begin
            // Each of the four accesses, against a region missing exactly that right.
            ktu_region rr = new_region(-1, 0, r.length);
            q.acc     = 2'(kind - 11 + rng.range(0, 1));
            rr.rights = 4'hF ^ (4'b1 << ktu_ref_model::right_of(c, q.acc));
            install(rr);
            q.key = rr.key();
            q.pd  = rr.pd;
            q.va  = rr.va;
            if (64'(q.len) > rr.length) q.len = int'(rr.length);
          end
          if (q.len == 0 && c >= CL_RPL) q.len = 1;
          void'(send(q));
          v = in_region(c, good[rng.range(0, good.size()-1)]);
          void'(send(v));
        end
      end
    end
  endtask
endclass
