// ktu_dram_model: the DMA context client as the key unit sees it (Unit interfaces, DMA client
// ports, Read client), over a byte memory holding the key table and the page lists. A read
// request is taken when rd_ready is high (rd_ready_pct of cycles); its response starts lat_min
// to lat_max cycles after acceptance, responses in request order, ceil(len/KEEP_W) beats
// with the first requested byte in lane 0 and unused lanes of the last beat zero, each beat
// held until rdr_ready. A read that overlaps an error range returns err on every beat (the
// whole read is one burst). Every read must be a whole key entry (32 bytes at KEY_BASE +
// index * 32, index below KEY_COUNT), one 8-byte page-list entry of a written list, or two
// consecutive entries of one list (the pages of a crossing request read together).
class ktu_dram_model extends omr_component;
  typedef struct {
    bit [`OMR_ADDR_W-1:0] addr;
    int unsigned          len;
    bit [`OMR_TAG_W-1:0]  tag;
    longint unsigned      due;
    bit                   err;
  } rd_t;

  vif_t              vif;
  virtual omr_clk_if core;
  ktu_ref_model      ref_m;
  byte unsigned      mem[bit               [`OMR_ADDR_W-1:0]];
  bit                ple_ok[bit            [`OMR_ADDR_W-1:0]];
  int unsigned       rd_ready_pct                              = 100;
  int unsigned       lat_min                                   = 20;
  int unsigned       lat_max                                   = 60;
  rd_t               rq               [$];
  longint unsigned   last_due;
  int unsigned       beat;
  // Statistics
  longint unsigned   n_rd;
  longint unsigned   n_rd_key;
  longint unsigned   n_rd_ple;
  longint unsigned   n_rd_err;
  int unsigned       n_out;
  int unsigned       max_out;
  longint unsigned   last_issue_cycle;

  function new(string name, omr_component parent, vif_t vif, virtual omr_clk_if core,
               ktu_ref_model ref_m);
    super.new(name, parent);
    this.vif   = vif;
    this.core  = core;
    this.ref_m = ref_m;
  endfunction

  function void write_byte(bit [`OMR_ADDR_W-1:0] a, byte unsigned b);
    mem[a] = b;
  endfunction

  function byte unsigned read_byte(bit [`OMR_ADDR_W-1:0] a);
    return mem.exists(a) ? mem[a] : 8'h00;
  endfunction

  // Writes a region's key entry and, for a paged region, its page list.
  function void write_region(ktu_region r);
    byte unsigned                   b                             [KEY_ENTRY_BYTES];
    bit           [`OMR_ADDR_W-1:0] a = ref_m.entry_addr(r.index);
    r.bytes(b);
    for (int i = 0; i < KEY_ENTRY_BYTES; i++) write_byte(a + `OMR_ADDR_W'(i), b[i]);
    if (r.paged) begin
      foreach (r.pages[p]) begin
        bit [`OMR_ADDR_W-1:0] la = r.pa + `OMR_ADDR_W'(p) * PLE_BYTES;
        for (int i = 0; i < PLE_BYTES; i++) write_byte(la + `OMR_ADDR_W'(i), r.pages[p][8*i+:8]);
        ple_ok[la] = 1'b1;
      end
    end
  endfunction

  function string read_kind(bit [`OMR_ADDR_W-1:0] a, int unsigned n);
    bit [`OMR_ADDR_W-1:0] off;
    if (n == KEY_ENTRY_BYTES && a >= ref_m.key_base) begin
      off = a - ref_m.key_base;
      if (off % `OMR_ADDR_W'(KEY_ENTRY_BYTES) == 0 &&
          off / `OMR_ADDR_W'(KEY_ENTRY_BYTES) < `OMR_ADDR_W'(ref_m.key_count))
        return "key";
    end
    if (n == PLE_BYTES && ple_ok.exists(a)) return "ple";
    // Two consecutive entries (a crossing request's pages p and p + 1 in one read).
    if (n == 2 * PLE_BYTES && ple_ok.exists(a) && ple_ok.exists(a + `OMR_ADDR_W'(PLE_BYTES)))
      return "ple";
    return "";
  endfunction

  function bit idle();
    return rq.size() == 0;
  endfunction

  function void reset_state();
    rq.delete();
    beat     = 0;
    n_out    = 0;
    last_due = 0;
  endfunction

  virtual task run();
    vif.rd_ready  <= 1'b0;
    vif.rdr_valid <= 1'b0;
    vif.rdr_data  <= '0;
    vif.rdr_tag   <= '0;
    vif.rdr_last  <= 1'b0;
    vif.rdr_err   <= 1'b0;
    forever begin
      @(posedge vif.clk);
      if (vif.rst) begin
        reset_state();
        vif.rd_ready  <= 1'b0;
        vif.rdr_valid <= 1'b0;
        continue;
      end
      sample ();
      drive();
    end
  endtask

  // Transfers made by this rising edge.
  function void sample ();
    if (vif.rd_valid && vif.rd_ready) begin
      rd_t   r;
      string k;
      r.addr = vif.rd_addr;
      r.len  = 32'(vif.rd_len);
      r.tag  = vif.rd_tag;
      k      = read_kind(r.addr, r.len);
      void'(check(
          k != "",
          $sformatf(
              "walk read of %0d bytes at %h is neither a key entry nor a page-list entry",
              r.len,
              r.addr)
      ));
      if (k == "key") n_rd_key++;
      if (k == "ple") n_rd_ple++;
      r.err = ref_m.read_errs(r.addr, r.len);
      if (r.err) n_rd_err++;
      r.due = core.cycle + longint'(rng.range(lat_min, lat_max));
      if (r.due < last_due) r.due = last_due;
      last_due = r.due;
      rq.push_back(r);
      info($sformatf(
           "walk read %s %h len %0d err %0d%s",
           k,
           r.addr,
           r.len,
           r.err,
           (k == "key") ? $sformatf(
               " (key index %0d)", (r.addr - ref_m.key_base) / `OMR_ADDR_W'(KEY_ENTRY_BYTES)
           ) : ""
           ), 2);
      n_rd++;
      n_out++;
      if (n_out > max_out) max_out = n_out;
      last_issue_cycle = core.cycle;
    end
    if (vif.rdr_valid && vif.rdr_ready) begin
      if (vif.rdr_last) begin
        void'(rq.pop_front());
        beat = 0;
        n_out--;
      end else begin
        beat++;
      end
    end
  endfunction

  function void drive();
    int unsigned              nb;
    bit          [DATA_W-1:0] d;
    vif.rd_ready <= rng.chance(rd_ready_pct);
    if (rq.size() != 0 && core.cycle >= rq[0].due) begin
      nb = (rq[0].len + KEEP_W - 1) / KEEP_W;
      d  = '0;
      for (int i = 0; i < KEEP_W; i++) begin
        int unsigned o = beat * KEEP_W + i;
        if (o < rq[0].len) d[8*i+:8] = read_byte(rq[0].addr + `OMR_ADDR_W'(o));
      end
      vif.rdr_valid <= 1'b1;
      vif.rdr_data  <= d;
      vif.rdr_tag   <= rq[0].tag;
      vif.rdr_last  <= (beat == nb - 1);
      vif.rdr_err   <= rq[0].err;
    end else begin
      vif.rdr_valid <= 1'b0;
    end
  endfunction
endclass
