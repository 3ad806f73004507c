// dma_gat_agent: one gather stream (request or response). It builds packets of 1 to max_frags
// fragments, each inside one 4 KB page of a read region, with err-marked fragments
// (err_pct) and zero-length packets (zero_pct: one fragment of length 0 with first and last),
// presents the fragments in order, holding each until ready, and takes payload beats with a
// random ready (rdy_pct). Payload beats belong to the oldest packet with payload; at its
// last beat the scoreboard checks the packet. pkt_len > 0 makes every packet one fragment of
// that length starting on a page boundary (the throughput tests).
class dma_gat_agent extends dma_component;
  virtual omr_dma_gat_if vif;
  dma_scoreboard sb;
  dma_ref_model refm;
  dma_cover cov;
  int stream;

  int n_todo;
  int idle_pct = 20;
  int gap_pct = 20;  // idle cycles between fragments of a packet
  int rdy_pct = 70;
  int max_frags = 6;
  int err_pct = 5;
  int zero_pct = 5;
  int max_pkts = 16;
  int pkt_len;
  int frag_max;  // > 0: fragment lengths 1 .. frag_max

  dma_gat_pkt cur;
  int fi;
  bit f_on;
  dma_gat_pkt outq[$];
  int n_made;
  int n_zero;
  data_t pd[$];
  keep_t pk[$];
  bit pe[$];
  bit pl[$];
  longint cyc;
  longint first_beat_cycle;
  longint last_beat_cycle;
  longint unsigned n_beats;
  longint unsigned n_bytes;

  function new(string name, int stream, dma_scoreboard sb, dma_ref_model refm, dma_cover cov);
    super.new(name);
    this.stream      = stream;
    this.sb          = sb;
    this.refm        = refm;
    this.cov         = cov;
    first_beat_cycle = -1;
  endfunction

  function void set_cycle(longint c);
    cyc = c;
  endfunction

  virtual function void reset_state();
    cur  = null;
    f_on = 1'b0;
    outq.delete();
    pd.delete();
    pk.delete();
    pe.delete();
    pl.delete();
  endfunction

  virtual function bit busy();
    return cur != null || outq.size() > 0 || n_made < n_todo;
  endfunction

  virtual function string status();
    return $sformatf(
        "%s: %0d of %0d packets made, %0d awaiting payload%s",
        name,
        n_made,
        n_todo,
        outq.size(),
        (outq.size() > 0) ? {", oldest ", outq[0].str()} : ""
    );
  endfunction

  function int frag_len();
    int r = rng.range(0, 99);
    if (frag_max > 0) return rng.range(1, frag_max);
    if (r < 25) return rng.range(1, 32);
    if (r < 50) return rng.range(33, 512);
    if (r < 80) return rng.range(513, PAGE_BYTES);
    if (r < 90) return PAGE_BYTES;
    return rng.range(1, PAGE_BYTES);
  endfunction

  // Builds the next packet and allocates its fragments; null when the allocator found no
  // free range this cycle.
  function dma_gat_pkt make();
    dma_gat_pkt      p;
    dma_gat_frag     f;
    int              nf;
    int              len;
    longint unsigned a;
    bit              ok;
    p = new(stream, cyc);
    if (pkt_len == 0 && rng.chance(zero_pct)) begin
      f = new();
      f.init(name, dma_addr_map::pick_frag(rng, 0), 0, 1'b0, cyc);
      f.first = 1'b1;
      f.last  = 1'b1;
      f.err   = rng.chance(20);
      p.frags.push_back(f);
      return p;
    end
    nf = (pkt_len > 0) ? 1 : rng.range(1, max_frags);
    for (int i = 0; i < nf; i++) begin
      len = (pkt_len > 0) ? pkt_len : frag_len();
      if (p.total + len > 2 * PAGE_BYTES) len = 2 * PAGE_BYTES - p.total;
      if (len <= 0) break;
      ok = 1'b0;
      for (int tries = 0; tries < 8 && !ok; tries++) begin
        a = dma_addr_map::pick_frag(rng, len);
        if (pkt_len > 0) a = (a / PAGE_L) * PAGE_L;
        ok = refm.rd_free(a, len);
      end
      if (!ok) begin
        foreach (p.frags[j]) refm.rd_remove(p.frags[j]);
        return null;
      end
      f     = new();
      f.err = (pkt_len == 0) && rng.chance(err_pct);
      f.init(name, a, len, f.err, cyc);
      refm.rd_add(f);
      p.frags.push_back(f);
      p.total += len;
    end
    foreach (p.frags[j]) begin
      p.frags[j].first = (j == 0);
      p.frags[j].last  = (j == p.frags.size() - 1);
    end
    return p;
  endfunction

  virtual function void drive(bit in_reset);
    dma_gat_frag f;
    if (in_reset) begin
      vif.frag_valid = 1'b0;
      vif.data_ready = 1'b0;
      return;
    end
    if (cur == null && n_made < n_todo && outq.size() < max_pkts && !rng.chance(idle_pct)) begin
      cur = make();
      if (cur != null) begin
        n_made++;
        fi = 0;
        if (cur.total > 0) outq.push_back(cur);
      end
    end
    if (cur != null && !f_on && (fi == 0 || !rng.chance(gap_pct))) f_on = 1'b1;
    vif.frag_valid = f_on;
    if (f_on) begin
      f              = cur.frags[fi];
      vif.frag_addr  = addr_t'(f.addr);
      vif.frag_len   = LEN_W'(f.len);
      vif.frag_first = f.first;
      vif.frag_last  = f.last;
      vif.frag_err   = f.err;
    end
    vif.data_ready = rng.chance(rdy_pct);
  endfunction

  virtual function void sample ();
    dma_gat_pkt p;
    if (vif.frag_valid && vif.frag_ready) begin
      f_on = 1'b0;
      cov.range_shape(name, cur.frags[fi].addr, cur.frags[fi].len);
      if (cur.frags[fi].err) begin
        cov.hit({name, "_err_marked_fragment"});
        sb.err_frag_windows[stream] += longint'((cur.frags[fi].addr + longint'(cur.frags[fi].len)
                                                 - 1) / 1024 - cur.frags[fi].addr / 1024 + 1);
      end
      fi++;
      if (fi == cur.frags.size()) begin
        cur.last_accept_cycle = cyc;
        if (cur.total == 0) begin
          cov.hit({name, "_zero_length_packet"});
          n_zero++;
        end
        if (cur.frags.size() > 1) cov.hit({name, "_multi_fragment_packet"});
        cur = null;
      end
    end
    if (vif.data_valid && vif.data_ready) begin
      if (!check(outq.size() > 0, "payload beat with no packet outstanding")) return;
      if (first_beat_cycle < 0) first_beat_cycle = cyc;
      last_beat_cycle = cyc;
      n_beats++;
      for (int i = 0; i < KEEP_W; i++) n_bytes += vif.data_keep[i];
      pd.push_back(vif.data_data);
      pk.push_back(vif.data_keep);
      pe.push_back(vif.data_err);
      pl.push_back(vif.data_last);
      if (vif.data_last || pd.size() > 2 * PAGE_BYTES / KEEP_W + 1) begin
        p = outq.pop_front();
        sb.check_pkt(p, pd, pk, pe, pl);
        pd.delete();
        pk.delete();
        pe.delete();
        pl.delete();
      end
    end
  endfunction

  virtual function void end_check();
    void'(check(
        outq.size() == 0 && cur == null,
        $sformatf(
            "%0d packets without their payload%s",
            outq.size(),
            (outq.size() > 0) ? {"; oldest ", outq[0].str()} : "")
    ));
  endfunction
endclass
