// omr_e2e_key_err: a key violation at the responder. On connection 0, two good Writes
// (completed), then a Write of 3 MTUs + 100 bytes whose rkey fails at B in one of four ways
// (+mode): bounds (the region ends inside packet 2: packets 0 and 1 are placed, packet 2 is
// refused), tag (the rkey's tag byte is wrong: packet 0 is refused), pd (the region belongs to
// another protection domain), rights (the region lacks remote write); then two more Writes
// behind it. Meanwhile connections 1 .. qps-1 carry background traffic into the same CQs.
// The reference model predicts: NAK access; A's QP in ERROR with OMR_ERR_REM_ACC (a QP error
// event), the failed WQE completing with that status and the two behind it with
// OMR_ERR_FLUSH; B's QP in ERROR with OMR_ERR_REM_ACC (an event); B's memory holding exactly
// the placed packets; the other connections unaffected.
class omr_e2e_key_err extends omr_e2e_fault_base;
  string mode;

  function new(string name, omr_env env);
    super.new(name, env);
    mode = plusarg_str("mode", "bounds");
  endfunction

  protected task bad_write(omr_e2e_conn c);
    omr_fw_agent         fb = env.node[1].fw;
    omr_mr               mr;
    omr_wqe              w;
    omr_ref_msg          m;
    int unsigned         mtu = c.qp[0].mtu();
    int unsigned         n = 3 * mtu + 100;
    bit           [63:0] va = 64'h0000_6600_0000_0000 + 64'(rng.range(0, 4095));
    bit           [15:0] rpd = pd;
    bit           [ 7:0] rights = 8'(1 << `OMR_KR_REMOTE_WRITE);
    bit           [63:0] raddr;
    int unsigned         rlen = 4 * mtu;
    byte unsigned        g                                                      [$];
    case (mode)
      "bounds": rlen = 2 * mtu + 40;
      "pd": rpd = pd ^ 16'h0101;
      "rights": rights = 8'(1 << `OMR_KR_LOCAL_WRITE) | 8'(1 << `OMR_KR_REMOTE_READ);
      "tag": ;
      default: error({"+mode: unknown mode ", mode});
    endcase
    mr    = fb.register_region(va, 64'(rlen), rpd, rights);
    raddr = mr.va;
    // The whole range the Write covers, and guards, hold the pattern and are tracked (the
    // region is contiguous, so bytes past its end are the allocation's padding).
    repeat (n + 2 * GUARD) g.push_back(GUARD_BYTE);
    for (int unsigned i = 0; i < n + 2 * GUARD; i++)
      env.node[1].mem.write8(mr.pa - GUARD64 + 64'(i), g[i]);
    model.track_pa(1, mr.pa - GUARD64, n + 2 * GUARD, $sformatf(
                   "target of the %s-violating Write", mode));
    w       = new_wqe(`OMR_WOP_WRITE);
    w.flags = 8'(1 << `OMR_WQF_SIGNALED);
    w.raddr = raddr;
    w.rkey  = (mode == "tag") ? {mr.key() [31:8], mr.key() [7:0] ^ 8'h5A} : mr.key();
    add_src_sges(w, 0, n, 2, 1'b1);
    post(c, 0, w, 1'b0, m);
    info($sformatf("violating Write (%s): %s", mode, m.convert2string()));
    flushed_msgs(c, 2);
    ring(c, 0);
  endtask

  virtual task body();
    info($sformatf("key violation at the responder (%s), %0d connections", mode, n_qps));
    setup_all();
    fork
      background();
      begin
        good_msgs(conns[0], 2, "connection 0: good Writes before the violation");
        bad_write(conns[0]);
      end
    join
    drain_traffic("key violation");
    finish_e2e();
  endtask
endclass
