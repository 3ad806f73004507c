// omr_e2e_read_table_full: more outstanding Reads than the responder's read-request table holds
// (Architecture, Configurations: read table, RDREQ_ENTRIES). Connections with the default
// RD_RESP_DEPTH (16) each post 16 Reads of +len (64) bytes until the Reads posted equal the
// table's entries (+entries, the configuration's: 16 connections at enclosure-100g, one at
// boot-25g), then one more connection posts one Read. B's memory holds the Reads' data reads
// (an extra latency of +hold cycles, long enough for every request to arrive first, checked)
// until the last request has reached B, and then releases them all: the held reads may return
// from the release on, and later ones take the plain latency. The hold is one event for every
// Read, not a latency per read: at most 64 (8) reads are outstanding on AXI, so a latency per
// read would hold the Reads in rounds of 64 and add one hold per round and per replay. So no
// Read leaves the table before the last one arrives. A connection posts only after every
// READ_REQ of the one before reached B's RX port and +gap (400) core_clk cycles passed, so the
// Read that finds the table full is the last one, and it is its QP's only WQE (Responder, Read
// requests, Window: a queue with no entry and the table full is refused; entries are never
// returned to other queues). The reference model (hold_reads) predicts: that Read is refused
// with NAK invalid, both of its QPs to ERROR with OMR_ERR_REM_INV (events on both sides), its
// CQE with that status and nothing placed; every other Read completes with its data once the
// hold ends. The cycle watchdog (+max_cycles) ends a run that does not finish, naming the
// oldest outstanding CQE.
class omr_e2e_read_table_full extends omr_e2e_read_base;
  int unsigned entries;
  int unsigned len;
  int unsigned gap;
  int unsigned hold;

  function new(string name, omr_env env);
    super.new(name, env);
    entries = plusarg_int("entries", omr_tb_cfg_pkg::RDREQ_ENTRIES);
    len     = plusarg_int("len", 64);
    gap     = plusarg_int("gap", 400);
    hold    = plusarg_int("hold", (entries / 16 + 2) * (gap + 3000) + 20000);
  endfunction

  virtual task body();
    omr_cq                       cq;
    omr_wqe                      w;
    omr_ref_msg                  m;
    omr_mr                       mr;
    omr_channel #(omr_frame)     b_rx = env.node[1].mac.rx_pub.subscribe({name, ".b_rx"});
    omr_frame                    f;
    omr_pkt                      p;
    bit                          seen;
    int unsigned                 n;
    longint unsigned             t_first = 0;
    longint unsigned             t_last = 0;
    int unsigned                 n_full;
    int unsigned                 n_posted = 0;
    omr_channel #(omr_axi_burst) b_rd = env.node[1].mem.rd_pub.subscribe({name, ".b_rd"});
    omr_axi_burst                rb;
    omr_axi_lat_range            held;
    int unsigned                 n_released = 0;
    setup_eq();
    for (int i = 0; i < 2; i++) begin
      make_cq(i, 0, 12, 1'b1, cq);
      make_cq(i, 1, 12, 1'b1, cq);
    end
    n_full = (entries + 15) / 16;
    connect(n_full + 1, -1, 1'b0, 0, 1);
    max_outstanding = 16;
    for (int i = 0; i < 2; i++) make_regions(i, 1, 65536, 1, (entries + 1) * (len + 256) + 65536);
    make_read_regions(1, 1, (entries + 1) * len + 8192);
    mr   = rsrc[1][0];
    held = env.node[1].mem.add_lat_range(mr.pa, mr.pa + mr.len, hold, 0);
    env.wd.set_note("enabling");
    env.enable();
    model.hold_reads(1, entries);
    info($sformatf(
         "%0d Reads of %0d bytes on %0d connections against a table of %0d, data held %0d cycles",
         entries + 1,
         len,
         n_full + 1,
         entries,
         hold
         ));
    foreach (conns[i]) begin
      int unsigned nr = (i == int'(n_full)) ? 1 : ((entries - i * 16 < 16) ? entries - i * 16 : 16);
      bit [23:0] last_psn;
      for (int unsigned r = 0; r < nr; r++) begin
        w       = new_wqe(`OMR_WOP_READ);
        w.flags = 8'(1 << `OMR_WQF_SIGNALED);
        w.raddr = mr.va + 64'(n_posted * len);
        w.rkey  = mr.key();
        add_read_sges(w, 0, len, 1, 1'b0);
        post(conns[i], 0, w, 1'b0, m);
        last_psn = m.first_psn;
        n_posted++;
      end
      ring(conns[i], 0);
      env.wd.set_note($sformatf("READ_REQs of connection %0d at B", i));
      seen = 1'b0;
      n    = 0;
      while (!seen && !stall_seen) begin
        @(posedge env.core.clk);
        n++;
        while (b_rx.try_get(
            f
        )) begin
          p = omr_wire::parse(f.data);
          if (p.is_transport && p.opcode == `OMR_OPC_READ_REQ &&
              p.dqpn[23:0] == 24'(conns[i].qp[1].qid)) begin
            if (i == 0 && t_first == 0) t_first = env.core.cycle;
            if (p.psn[23:0] == last_psn) begin
              seen   = 1'b1;
              t_last = env.core.cycle;
            end
          end
        end
        if (n > 50000) stalled_now($sformatf("READ_REQs of connection %0d never reached B", i));
      end
      env.wait_core(gap);
    end
    // The premise: no Read's data could come back before the last request reached B (the
    // first data read cannot be issued before the first request arrived).
    void'(check(
        t_last < t_first + 64'(hold),
        $sformatf(
            "every READ_REQ reached B (cycles %0d to %0d) within the hold of %0d cycles",
            t_first,
            t_last,
            hold)
    ));
    // The release: reads issued from now on take the plain latency, and every held read may
    // return from this cycle on (its R beats then follow the memory model's usual order).
    held.extra_rd = 0;
    while (b_rd.try_get(
        rb
    )) begin
      if (held.overlaps(rb.addr, rb.total_bytes()) && rb.ready_cycle > env.core.cycle) begin
        rb.ready_cycle = env.core.cycle;
        n_released++;
      end
    end
    info($sformatf("hold released at cycle %0d: %0d held data reads", env.core.cycle, n_released));
    drain_traffic("read table full");
    void'(check(
        held.hits != 0 && n_released != 0,
        $sformatf(
            "the Reads' data reads were held (%0d delayed, %0d held at the release)",
            held.hits,
            n_released)
    ));
    finish_e2e();
  endtask
endclass
