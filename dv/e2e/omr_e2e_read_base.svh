// omr_e2e_read_base: the helpers of the tests that post RDMA Reads, on top of omr_e2e_base:
//   make_read_regions  regions the peer may read (local read and remote read), filled with
//                      random bytes: the sources of the Reads the peer posts;
//   read_wqe           a Read of n bytes from side d of connection c: the remote range inside
//                      one of the peer's readable regions, the local buffer nsge SGEs (1 to
//                      16), each a tracked destination area of side d with guard bytes;
//   set_read_depths    the RD_RESP_DEPTH of the first n connections' QPs (both sides), and
//                      RD_REQ_DEPTH, the requester's limit, to the same value, so that
//                      their sum stays within the responder's read-request table
//                      (*Responder*, Read requests, Window: firmware keeps the sum of the
//                      depths of the queues that take Reads at most RDREQ_ENTRIES; entries are
//                      never returned to other queues); returns the depth.
// The Reads' sources are never written by any message of a test built on these helpers, so
// every Read's data is the region's initial contents; tests that write a Read's source (the
// fence test) say so.
virtual class omr_e2e_read_base extends omr_e2e_base;
  omr_mr rsrc[2][$];

  function new(string name, omr_env env);
    super.new(name, env);
  endfunction

  task make_read_regions(int node, int unsigned n, int unsigned bytes, int unsigned paged_pct = 0);
    omr_fw_agent         fw = env.node[node].fw;
    omr_mr               mr;
    byte unsigned        b                      [$];
    bit           [63:0] va;
    for (int unsigned r = 0; r < n; r++) begin
      va = 64'h0000_6A00_0000_0000 + (64'(node) << 36) + (64'(r) << 28) + 64'(rng.range(0, 4095));
      mr = fw.register_region(
          va,
          64'(bytes),
          pd,
          8'((1 << `OMR_KR_LOCAL_READ) | (1 << `OMR_KR_REMOTE_READ)),
          rng.chance(
              paged_pct)
      );
      fill_random(node, mr, mr.va, bytes, b);
      rsrc[node].push_back(mr);
    end
  endtask

  // The local buffer of a Read: n bytes in nsge SGEs over tracked destination areas of side d.
  function void add_read_sges(omr_wqe w, int d, int unsigned n, int unsigned nsge, bit unaligned);
    int unsigned        pieces[$];
    omr_mr              mr;
    bit          [63:0] va;
    split(n, nsge, pieces);
    foreach (pieces[i]) begin
      va = dst_area(d, pieces[i], unaligned, mr);
      w.add_sge(va, pieces[i], mr.key());
    end
  endfunction

  // Depth per queue for n queues taking Reads: RDREQ_ENTRIES / n, at most 16 (field value 0),
  // at least 1 (n above RDREQ_ENTRIES is the caller's error). The context lines are written
  // again before the queues carry traffic, then invalidated (DRAM structures, QP context line).
  task set_read_depths(int unsigned n, output int unsigned depth);
    byte unsigned b[$];
    depth = (n == 0) ? 16 : omr_tb_cfg_pkg::RDREQ_ENTRIES / n;
    if (depth > 16) depth = 16;
    if (depth == 0) begin
      error($sformatf(
            "%0d queues taking Reads exceed the read-request table of %0d",
            n,
            omr_tb_cfg_pkg::RDREQ_ENTRIES
            ));
      depth = 1;
    end
    for (int unsigned i = 0; i < n && i < conns.size(); i++) begin
      for (int s = 0; s < 2; s++) begin
        conns[i].qp[s].rd_resp_depth = 4'((depth == 16) ? 0 : depth);
        // The requester's limit is the peer responder's depth (DRAM structures, RD_REQ_DEPTH).
        conns[i].qp[s].rd_req_depth  = 4'((depth == 16) ? 0 : depth);
        conns[i].qp[s].context_bytes(b);
        env.node[s].mem.write_bytes(
            env.node[s].fw.ctx_base + 64'(conns[i].qp[s].qid) * `OMR_CTX_BYTES, b);
        env.node[s].fw.qp_cmd(`OMR_QPC_INVAL, conns[i].qp[s].qid);
      end
    end
  endtask

  function omr_wqe read_wqe(omr_e2e_conn c, int d, int unsigned n, int unsigned nsge,
                            bit unaligned);
    omr_wqe          w = new_wqe(`OMR_WOP_READ);
    omr_mr           mr;
    longint unsigned off;
    w.flags &= ~8'(1 << `OMR_WQF_SOLICITED);
    if (rsrc[1-d].size() == 0) begin
      error($sformatf("no readable region on %s for a Read", env.node[1-d].label));
      return w;
    end
    mr = rsrc[1-d][rng.range(0, rsrc[1-d].size()-1)];
    if (mr.len < 64'(n)) error($sformatf("Read of %0d bytes from a region of %0d", n, mr.len));
    off = (mr.len > 64'(n)) ? 64'(rng.range(0, 32'(mr.len - 64'(n)))) : 0;
    if (!unaligned) off = off & ~64'd63;
    w.raddr = mr.va + off;
    w.rkey  = mr.key();
    add_read_sges(w, d, n, nsge, unaligned);
    return w;
  endfunction
endclass
