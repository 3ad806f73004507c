// omr_e2e_dbg_key: debug reads of the key and page caches under traffic, through the key
// unit's register block (Key and translation unit chapter, Registers: CMD 4 and 5, ARG,
// DBG_STATUS, DBG_DATA). A has two contiguous and two paged source regions, B two contiguous
// and two paged destination regions; +qps connections (default 8) each send +msgs Writes
// (default 12, one byte to four MTUs, 1 to 4 SGEs) from A, so A's key unit looks up source keys
// (gathers) and B's destination keys (placement). While traffic runs, and once after it, the
// test reads on both instances the key cache slot of every region registered there (slot =
// key index mod KEY_ENTRIES, direct mapped) and every page cache slot:
//   key slot: the chapter gives the order of the fields ({pa, valid, paged, rights, pd, length,
//     va, key index, tag}, least significant word first) but not the widths of length, rights
//     and pa; the test compares the fields below bit 96, whose widths the key format (DRAM
//     structures, Key table: tag 8 bits, index 24) and the key unit's request (va 64 bits) fix:
//     when bits [31:0] equal a region's key, bits [95:32] must be that region's base VA, and
//     after the traffic every region whose key a message used, and whose slot no other
//     region of the instance maps to, must be in its slot (nothing invalidates a key here);
//     the other fields are not checked;
//   page slot: when the valid bit (96) is set, the key index [23:0] names a paged region of
//     that instance, the page index [59:24] is below its page count, the slot is (page index
//     XOR key index) mod PAGE_ENTRIES, and the physical page number [95:60] is that page's
//     physical address / 4096 from the region's page list. After the traffic at least one
//     page slot per instance is valid.
// Each read's data must be valid (DBG_STATUS[0] set, [1] clear) within DBG_BOUND cycles of the
// command. The chapter says "at most a few cycles after the command" without a figure:
// DBG_BOUND (32 core_clk cycles, from the command write's completion to the completion of the
// status read that shows the data, AXI4-Lite access time included) is this test's reading.
// With +window=1 (rc_dbg_key_win_*) the same reads go through the observability block's debug
// window (Observability chapter, Debug window: targets 4 and 5, the entry in DBG_DATA words 0
// to 6 in the key unit's layout), each answered without DBG_STATUS[1] and within that
// chapter's bound of 24 cycles (a status read issued later than that must not see busy).
class omr_e2e_dbg_key extends omr_e2e_base;
  localparam int unsigned DBG_BOUND = 32;
  // Debug window targets 4 and 5: at most 24 cycles (Observability chapter, Debug window,
  // Priority and wait).
  localparam int unsigned WIN_BOUND = 24;
  localparam int unsigned KEY_ENTRIES = omr_tb_cfg_pkg::KEY_ENTRIES;
  // Page cache entries (Key and translation unit chapter, Parameters).
`ifdef CFG_BOOT
  localparam int unsigned PAGE_ENTRIES = 32;
`else
  localparam int unsigned PAGE_ENTRIES = 256;
`endif

  int unsigned n_qps;
  int unsigned n_msgs;
  bit          window;
  bit          running;
  bit          used         [2][int unsigned];
  int unsigned n_reads;
  int unsigned n_key_match;
  int unsigned n_page_valid;
  int unsigned n_busy_checked;
  int unsigned worst;

  function new(string name, omr_env env);
    super.new(name, env);
    n_qps  = plusarg_int("qps", 8);
    n_msgs = plusarg_int("msgs", 12);
    window = plusarg_int("window", 0) != 0;
  endfunction

  task sender(omr_e2e_conn c);
    omr_wqe      w;
    omr_ref_msg  m;
    int unsigned batch = 0;
    for (int unsigned k = 0; k < n_msgs; k++) begin
      w = write_wqe(c, 0, 1'b0, rng.range(1, 4 * c.qp[0].mtu()), rng.range(1, 4), 1'b1);
      w.flags |= 8'(1 << `OMR_WQF_SIGNALED);
      foreach (w.sge_key[i]) used[0][32'(w.sge_key[i][31:8])] = 1'b1;
      used[1][32'(w.rkey[31:8])] = 1'b1;
      post(c, 0, w, 1'b0, m);
      if (++batch >= 2 || k == n_msgs - 1) begin
        ring(c, 0);
        batch = 0;
        env.wait_core(rng.range(0, 300));
      end
    end
  endtask

  task check_read(int node, bit page, int unsigned slot, output bit [223:0] d);
    int unsigned cyc;
    bit          ok;
    if (window) begin
      bit [31:0] data[32];
      bit [31:0] info;
      bit [31:0] st;
      env.node[node].fw.win_read(page ? 5 : 4, slot, 4 * WIN_BOUND, data, info, st, cyc, ok);
      for (int i = 0; i < 7; i++) d[32*i+:32] = data[i];
      void'(check(ok && !st[1] && cyc <= WIN_BOUND, $sformatf(
                  "%s %s cache slot %0d: debug window read answered, no error (DBG_STATUS 0x%08h), still busy %0d cycles after the command (bound %0d)",
                  env.node[node].label,
                  page ? "page" : "key",
                  slot,
                  st,
                  cyc,
                  WIN_BOUND
                  )));
    end else begin
      env.node[node].fw.ktu_dbg_read(page, slot, 4 * DBG_BOUND, d, cyc, ok);
      void'(check(ok && cyc <= DBG_BOUND, $sformatf(
                  "%s %s cache slot %0d: debug data valid after %0d cycles (bound %0d)%s",
                  env.node[node].label,
                  page ? "page" : "key",
                  slot,
                  cyc,
                  DBG_BOUND,
                  ok ? "" : ", not valid"
                  )));
    end
    n_reads++;
    if (cyc > worst) worst = cyc;
  endtask

  // The key slot of every region of `node`; final: every used key without a slot conflict
  // must be present.
  task key_round(int node, bit final_round);
    omr_fw_agent         fw = env.node[node].fw;
    bit          [223:0] d;
    int unsigned         owners [int unsigned];
    foreach (fw.mrs[k]) begin
      int unsigned s = k % KEY_ENTRIES;
      owners[s] = owners.exists(s) ? owners[s] + 1 : 1;
    end
    foreach (fw.mrs[k]) begin
      omr_mr       mr = fw.mrs[k];
      int unsigned s = k % KEY_ENTRIES;
      check_read(node, 1'b0, s, d);
      if (d[31:0] == mr.key()) begin
        n_key_match++;
        if (running) n_busy_checked++;
        void'(check(d[95:32] == mr.va, $sformatf(
                    "%s key slot %0d holds key 0x%08h with VA 0x%0h, the region's is 0x%0h",
                    env.node[node].label,
                    s,
                    mr.key(),
                    d[95:32],
                    mr.va
                    )));
      end else if (final_round && used[node].exists(k) && owners[s] == 1) begin
        void'(check(1'b0, $sformatf(
                    "%s key slot %0d holds index %0d tag 0x%02h after the traffic, key 0x%08h (used, no other key in the slot) expected",
                    env.node[node].label,
                    s,
                    d[31:8],
                    d[7:0],
                    mr.key()
                    )));
      end
    end
  endtask

  // Every page slot of `node`; returns the number of valid ones.
  task page_round(int node, output int unsigned n_valid);
    omr_fw_agent         fw = env.node[node].fw;
    bit          [223:0] d;
    bit          [ 23:0] k;
    bit          [ 35:0] p;
    bit          [ 35:0] ppn;
    n_valid = 0;
    for (int unsigned s = 0; s < PAGE_ENTRIES; s++) begin
      check_read(node, 1'b1, s, d);
      if (!d[96]) continue;
      n_valid++;
      n_page_valid++;
      if (running) n_busy_checked++;
      k   = d[23:0];
      p   = d[59:24];
      ppn = d[95:60];
      if (!fw.mrs.exists(32'(k)) || !fw.mrs[32'(k)].paged) begin
        void'(check(1'b0, $sformatf(
                    "%s page slot %0d valid with key index %0d, no paged region of that index",
                    env.node[node].label,
                    s,
                    k
                    )));
        continue;
      end
      if (64'(p) >= 64'(fw.mrs[32'(k)].pages.size())) begin
        void'(check(1'b0, $sformatf(
                    "%s page slot %0d: key %0d page index %0d, the region has %0d pages",
                    env.node[node].label,
                    s,
                    k,
                    p,
                    fw.mrs[32'(k)].pages.size()
                    )));
        continue;
      end
      void'(check(32'((p ^ 36'(k)) % 36'(PAGE_ENTRIES)) == s && 64'(ppn) == fw.mrs[32'(k)].pages[p] >> 12,
                  $sformatf(
                  "%s page slot %0d: key %0d page %0d physical page 0x%0h, page list gives 0x%0h in slot %0d",
                  env.node[node].label,
                  s,
                  k,
                  p,
                  ppn,
                  fw.mrs[32'(k)].pages[p] >> 12,
                  (p ^ 36'(k)) % 36'(PAGE_ENTRIES)
                  )));
    end
  endtask

  task reader();
    int unsigned nv;
    while (running) begin
      for (int nd = 0; nd < 2; nd++) begin
        key_round(nd, 1'b0);
        page_round(nd, nv);
      end
    end
    for (int nd = 0; nd < 2; nd++) begin
      key_round(nd, 1'b1);
      page_round(nd, nv);
      void'(check(nv != 0, $sformatf(
                  "%s: at least one valid page cache slot after the traffic (%0d)",
                  env.node[nd].label,
                  nv
                  )));
    end
  endtask

  virtual task body();
    omr_cq cq;
    info($sformatf("key and page cache debug reads: %0d connections x %0d Writes", n_qps, n_msgs));
    setup_eq();
    for (int i = 0; i < 2; i++) begin
      make_cq(i, 0, 12, 1'b1, cq);
      make_cq(i, 1, 12, 1'b1, cq);
    end
    connect(n_qps, -1, 1'b0, 0, 1);
    make_regions(0, 2, 1 << 17, 0, 0, 0);
    make_regions(0, 2, 1 << 17, 0, 0, 100);
    make_regions(1, 0, 0, 2, n_qps * n_msgs * 4 * omr_tb_cfg_pkg::MAX_MTU / 2 + (1 << 16), 0);
    make_regions(1, 0, 0, 2, n_qps * n_msgs * 4 * omr_tb_cfg_pkg::MAX_MTU / 2 + (1 << 16), 100);
    env.enable();
    running = 1'b1;
    fork
      begin
        foreach (conns[c]) begin
          automatic int unsigned cc = c;
          fork
            sender(conns[cc]);
          join_none
        end
        wait fork;
        drain_traffic("key and page cache debug reads");
        running = 1'b0;
      end
      reader();
    join
    info($sformatf(
         "key unit debug reads: %0d reads, %0d key slots holding their region's key, %0d valid page slots, %0d checked under traffic, the longest %0d cycles",
         n_reads,
         n_key_match,
         n_page_valid,
         n_busy_checked,
         worst
         ));
    void'(check(n_busy_checked != 0, "key unit debug reads: slots checked under traffic"));
    finish_e2e();
  endtask
endclass
