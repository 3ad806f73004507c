// ktu_test: base of the key unit tests. run() places the key table and the page lists in
// DRAM, starts the environment, resets the DUT, runs the test's body(), waits until every
// request has its results, runs the end-of-test checks and prints the verdict (omr_report:
// TEST PASSED only when no check failed and some check ran). Helpers build regions (key
// entries with their page lists) and requests inside or around them; every request is
// predicted by the reference model before it is queued.
// Plusargs: +n=N requests per client (default 400), +seed=N.
class ktu_test extends omr_component;
  ktu_env                        env;
  int unsigned                   n;
  ktu_region                     regs                     [  $];
  bit                            used_index[int unsigned];
  bit          [`OMR_ADDR_W-1:0] list_next;
  bit          [ `OMR_TAG_W-1:0] next_tag                 [NCL];
  bit          [           15:0] pds                      [  4];
  int unsigned                   max_pages;

  function new(string name, ktu_env env);
    super.new(name, env);
    this.env  = env;
    n         = plusarg_int("n", 400);
    max_pages = 64;
    foreach (pds[i]) pds[i] = 16'(rng.next());
  endfunction

  // Table placement: KEY_BASE 32-byte aligned, KEY_COUNT given by the test; page lists in an
  // area of their own after the table.
  function void place_table(int unsigned key_count);
    env.ref_m.key_count = key_count;
    env.ref_m.key_base  = (`OMR_ADDR_W'(rng.next64()) & 48'h3FFF_FFFF_F000) +
        `OMR_ADDR_W'(KEY_ENTRY_BYTES * rng.range(0, 127));
    list_next = env.ref_m.key_base + `OMR_ADDR_W'(key_count) * KEY_ENTRY_BYTES +
        `OMR_ADDR_W'(8 * rng.range(1, 512));
  endfunction

  function int unsigned free_index(int unsigned lo = 0, int hi = -1);
    if (hi < 0) hi = int'(env.ref_m.key_count) - 1;
    for (int i = 0; i < 100000; i++) begin
      int unsigned k = rng.range(lo, hi);
      if (!used_index.exists(k)) begin
        used_index[k] = 1'b1;
        return k;
      end
    end
    fatal("no free key index");
    return 0;
  endfunction

  // A new region at key index `index` (-1: a free random one); paged < 0 picks the kind.
  function ktu_region new_region(int index = -1, int paged = -1, bit [63:0] length = 0);
    ktu_region   r = new();
    int unsigned np;
    r.index             = (index < 0) ? free_index() : index;
    used_index[r.index] = 1'b1;
    r.tag               = rng.next_byte();
    r.pd                = pds[rng.range(0, 3)];
    r.rights            = rng.chance(85) ? 4'hF : 4'(rng.range(1, 15));
    r.valid             = 1'b1;
    r.paged             = (paged < 0) ? rng.chance(40) : (paged != 0);
    if (rng.chance(50)) r.va = rng.next64() & 64'h0000_7FFF_FFFF_FFFF;
    else r.va = rng.next64() & 64'h7FFF_FFFF_FFFF_FFFF;
    if (length == 0) begin
      if (r.paged) length = 64'(rng.range(1, max_pages * PAGE_BYTES - PAGE_BYTES));
      else if (rng.chance(30)) length = 64'(rng.range(1, 3 * PAGE_BYTES));
      else if (rng.chance(70)) length = 64'(rng.range(1, 1 << 20));
      else length = {rng.next(), rng.next()} & 64'h0000_00FF_FFFF_FFFF;
    end
    r.length = length;
    if (r.paged) begin
      np   = r.n_pages();
      r.pa = list_next;
      list_next += `OMR_ADDR_W'(np) * PLE_BYTES + `OMR_ADDR_W'(8 * rng.range(0, 4));
      for (int p = 0; p < np; p++)
      r.pages.push_back(`OMR_ADDR_W'(rng.next64()) & 48'h7FFF_FFFF_F000);
    end else begin
      r.pa = `OMR_ADDR_W'(rng.next64()) & 48'h3FFF_FFFF_FFFF;
    end
    return r;
  endfunction

  // Enters a region in the reference model and in DRAM.
  function void install(ktu_region r);
    env.ref_m.regions[r.index] = r;
    env.dram.write_region(r);
    regs.push_back(r);
  endfunction

  function int unsigned pick_len(bit [63:0] room);
    int unsigned l;
    int unsigned w = rng.range(0, 99);
    if (w < 10) l = rng.range(1, 16);
    else if (w < 25) l = KEEP_W * rng.range(1, MAX_REQ_LEN / KEEP_W);
    else if (w < 33) l = MAX_REQ_LEN;
    else l = rng.range(1, MAX_REQ_LEN);
    if (64'(l) > room) l = int'(room);
    return l;
  endfunction

  // A request of client c inside region r; the access is one the client may ask for (for
  // rpl/rtx a random acc). The request is not yet predicted.
  function ktu_req in_region(int c, ktu_region r, int len = -1);
    ktu_req        q = new();
    bit     [63:0] off;
    q.client = c;
    q.qid = QID_W'(rng.range(0, NUM_QUEUES - 1));
    q.pd = r.pd;
    q.key = r.key();
    q.len = (len < 0) ? pick_len(r.length) : len;
    off = (r.length > 64'(q.len)) ? ({rng.next(), rng.next()} % (r.length - 64'(q.len) + 1)) : 0;
    if (rng.chance(15)) off = 0;
    if (rng.chance(15) && r.length >= 64'(q.len)) off = r.length - 64'(q.len);
    q.va    = r.va + off;
    q.first = 1'b1;
    q.last  = 1'b1;
    q.acc   = 2'(rng.range(0, 3));
    return q;
  endfunction

  // Predicts q and queues it on its client; returns 0 (and drops q) when the model calls its
  // outcome open.
  function bit send(ktu_req q);
    if (q.client >= CL_RPL) begin
      q.tag   = next_tag[q.client]++;
      q.first = 1'b1;
      q.last  = 1'b1;
    end
    if (!env.ref_m.predict(q)) return 1'b0;
    env.ag[q.client].q.push_back(q);
    return 1'b1;
  endfunction

  // A gather packet of 1 to 3 pieces on client c (gat or rrd), each in a random region of rs.
  function void send_packet(int c, ktu_region rs[$], int qid = -1);
    int             np = rng.range(1, 3);
    bit [QID_W-1:0] qq = (qid < 0) ? QID_W'(rng.range(0, NUM_QUEUES - 1)) : QID_W'(qid);
    for (int i = 0; i < np; i++) begin
      ktu_req q = in_region(c, rs[rng.range(0, rs.size()-1)]);
      q.qid   = qq;
      q.first = (i == 0);
      q.last  = (i == np - 1);
      if (!env.ref_m.predict(q)) begin
        // Keep the packet's first/last framing: an open outcome is replaced by a zero length.
        q.len = 0;
        void'(env.ref_m.predict(q));
      end
      env.ag[c].q.push_back(q);
    end
  endfunction

  // Waits until every client's queue has been offered and every result has come.
  task drain(string what);
    env.wait_idle(what);
  endtask

  virtual task body();
  endtask

  task run();
    $display("TEST %s config %s seed %0d", name, CFG_NAME, omr_seed::get());
    if (env.ref_m.key_count == 0) place_table(KEY_ENTRIES * 8);
    env.start();
    env.reset();
    body();
    drain("end of test");
    finish();
  endtask

  function void finish();
    string evs = "";
    env.end_check();
    // Event pulses the bench can count exactly (key unit chapter, Events): one walk-issued
    // pulse per walk read, one walk-error pulse per walk read that returned an error.
    void'(check(
        env.ev_count[4] == env.dram.n_rd,
        $sformatf(
            "%0d walk-issued events, %0d walk reads", env.ev_count[4], env.dram.n_rd)
    ));
    void'(check(
        env.ev_count[5] == env.dram.n_rd_err,
        $sformatf(
            "%0d walk-error events, %0d walk reads with an error",
            env.ev_count[5],
            env.dram.n_rd_err)
    ));
    for (int e = 0; e < 9; e++) evs = {evs, $sformatf(" ev%0d=%0d", e, env.ev_count[e])};
    $display("EVENTS%s", evs);
    for (int c = 0; c < NCL; c++) $display("%s", env.sb.lat[c].str());
    $display("RESULT test=%s config=%s requests=%0d pieces=%0d err_pieces=%0d reports=%0d", name,
             CFG_NAME, env.sb.n_reqs, env.sb.n_pieces, env.sb.n_err_pieces, env.sb.n_reps);
    $display("PREDICTED ok=%0d split=%0d viol=%0d walk_err=%0d zero=%0d", env.ref_m.n_ok,
             env.ref_m.n_split, env.ref_m.n_viol, env.ref_m.n_walk_err, env.ref_m.n_zero);
    $display("WALKS reads=%0d key=%0d page=%0d err=%0d max_outstanding=%0d", env.dram.n_rd,
             env.dram.n_rd_key, env.dram.n_rd_ple, env.dram.n_rd_err, env.dram.max_out);
    omr_report::finish();
  endfunction
endclass
