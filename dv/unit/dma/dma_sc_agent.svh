// dma_sc_agent: one scatter port (responder or requester RX). It allocates RX buffer frames
// (random size 1 to 4352 bytes) and plans 1 to max_frags scatters per frame: random offset
// and length inside the frame (zero_pct of them zero-length), the last one with free; with
// tail_zero_pct the free goes on an extra zero-length scatter at the end, and with
// only_zero_pct a frame gets one zero-length scatter with free and nothing else. Up to two
// frames are open at a time and their scatters interleave. Destinations come from the write
// allocator. Each request is held until ready; its sequence number is checked at acceptance
// and its completion against the oldest accepted request of the port.
class dma_sc_agent extends dma_component;
  virtual omr_dma_sc_if vif;
  dma_scoreboard sb;
  dma_ref_model refm;
  dma_rxb_model rxb;
  dma_cover cov;
  int port;

  int n_frames;
  int idle_pct = 20;
  int max_frags = 4;
  int zero_pct = 8;
  int tail_zero_pct = 10;
  int only_zero_pct = 5;
  int zero_run;  // > 0: frames of zero_run zero-length scatters, free last
  int frame_len;  // > 0: frames of one aligned scatter of this length
  int max_open = 2;
  int max_out = 16;

  dma_sc_plan open[$];
  dma_sc_req cur;
  dma_sc_req cplq[$];
  int n_made_frames;
  int n_sc;
  longint cyc;
  bit [7:0] next_tag;

  function new(string name, int port, dma_scoreboard sb, dma_ref_model refm, dma_rxb_model rxb,
               dma_cover cov);
    super.new(name);
    this.port = port;
    this.sb   = sb;
    this.refm = refm;
    this.rxb  = rxb;
    this.cov  = cov;
  endfunction

  function void set_cycle(longint c);
    cyc = c;
  endfunction

  virtual function void reset_state();
    open.delete();
    cur = null;
    cplq.delete();
  endfunction

  virtual function bit busy();
    return cur != null || cplq.size() > 0 || open.size() > 0 || n_made_frames < n_frames;
  endfunction

  virtual function string status();
    return $sformatf(
        "%s: %0d of %0d frames, %0d open, %0d awaiting completion%s",
        name,
        n_made_frames,
        n_frames,
        open.size(),
        cplq.size(),
        (cplq.size() > 0) ? {", oldest ", cplq[0].str_sc()} : ""
    );
  endfunction

  function dma_sc_plan new_frame();
    dma_sc_plan p;
    int         size;
    int         n;
    int         o;
    int         l;
    size = (frame_len > 0) ?
        frame_len : (rng.chance(30) ? rng.range(1, 256) : rng.range(1, MAX_LEN + 256));
    p = new();
    p.handle = rxb.alloc(size);
    if (p.handle < 0) return null;
    p.gen  = rxb.frames[p.handle].gen;
    p.size = size;
    if (zero_run > 0) begin
      for (int i = 0; i < zero_run; i++) begin
        p.off.push_back(rng.range(0, size - 1));
        p.len.push_back(0);
        p.free.push_back(i == zero_run - 1);
      end
      return p;
    end
    if (frame_len > 0) begin
      p.off.push_back(0);
      p.len.push_back(frame_len);
      p.free.push_back(1'b1);
      return p;
    end
    if (rng.chance(only_zero_pct)) begin
      p.off.push_back(rng.range(0, size - 1));
      p.len.push_back(0);
      p.free.push_back(1'b1);
      cov.hit({name, "_frame_only_zero_length_free"});
      return p;
    end
    n = rng.range(1, max_frags);
    for (int i = 0; i < n; i++) begin
      o = rng.chance(30) ? 0 : rng.range(0, size - 1);
      l = rng.chance(zero_pct) ? 0 : rng.range(1, (size - o > MAX_LEN) ? MAX_LEN : size - o);
      if (rng.chance(15)) l = size - o > MAX_LEN ? MAX_LEN : size - o;
      p.off.push_back(o);
      p.len.push_back(l);
      p.free.push_back(1'b0);
    end
    if (rng.chance(tail_zero_pct)) begin
      p.off.push_back(rng.range(0, size - 1));
      p.len.push_back(0);
      p.free.push_back(1'b1);
      cov.hit({name, "_zero_length_free_after_data"});
    end else begin
      p.free[p.free.size()-1] = 1'b1;
    end
    return p;
  endfunction

  function dma_sc_req make();
    dma_sc_plan      p;
    dma_sc_req       t;
    int              k;
    longint unsigned a;
    bit              ok;
    if (open.size() < max_open && n_made_frames < n_frames) begin
      p = new_frame();
      if (p != null) begin
        open.push_back(p);
        n_made_frames++;
      end
    end
    if (open.size() == 0) return null;
    k  = rng.range(0, open.size() - 1);
    p  = open[k];
    ok = (p.len[0] == 0);
    a  = dma_addr_map::pick_wr(rng, (p.len[0] == 0) ? 1 : p.len[0]);
    for (int tries = 0; tries < 8 && !ok; tries++) begin
      a = dma_addr_map::pick_wr(rng, p.len[0]);
      if (frame_len > 0) a = (a / PAGE_L) * PAGE_L;
      ok = refm.wr_free(a, p.len[0]);
    end
    if (!ok) return null;
    t = new();
    t.init_wr(name, a, p.len[0], cyc);
    t.port   = port;
    t.handle = p.handle;
    t.gen    = p.gen;
    t.off    = p.off[0];
    t.free   = p.free[0];
    t.tag    = next_tag++;
    void'(p.off.pop_front());
    void'(p.len.pop_front());
    void'(p.free.pop_front());
    if (p.off.size() == 0) open.delete(k);
    refm.wr_add(t);
    return t;
  endfunction

  virtual function void drive(bit in_reset);
    if (in_reset) begin
      vif.valid = 1'b0;
      return;
    end
    if (cur == null && cplq.size() < max_out && !rng.chance(idle_pct)) cur = make();
    vif.valid  = (cur != null);
    vif.addr   = (cur != null) ? addr_t'(cur.addr) : addr_t'(rng.next64());
    vif.len    = (cur != null) ? LEN_W'(cur.len) : LEN_W'(rng.range(0, MAX_LEN));
    vif.handle = (cur != null) ? RXH_W'(cur.handle) : RXH_W'(rng.next());
    vif.off    = (cur != null) ? LEN_W'(cur.off) : LEN_W'(rng.next());
    vif.free   = (cur != null) ? cur.free : rng.chance(50);
    vif.tag    = (cur != null) ? cur.tag : rng.next_byte();
  endfunction

  virtual function void sample ();
    dma_sc_req t;
    if (vif.valid && vif.ready) begin
      cur.accept_cycle = cyc;
      cur.accepted     = 1'b1;
      cov.range_shape(name, cur.addr, cur.len);
      if (cur.off % KEEP_W != 0) cov.hit({name, "_unaligned_source"});
      sb.sc_accept(cur, vif.seq);
      rxb.on_sc_accept(cur);
      if (cur.len == 0)
        cov.hit(cur.free ? string'("scatter_zero_length_free") : string'("scatter_zero_length"));
      cplq.push_back(cur);
      n_sc++;
      cur = null;
    end
    if (vif.cpl_valid) begin
      if (!check(cplq.size() > 0, "completion with no scatter outstanding")) return;
      t = cplq.pop_front();
      sb.check_wr_done(t, t.tag, vif.cpl_tag, vif.cpl_err);
      sb.n_sc_checked[port]++;
    end
  endfunction

  virtual function void end_check();
    void'(check(
        cplq.size() == 0 && cur == null,
        $sformatf(
            "%0d scatters never completed%s",
            cplq.size(),
            (cplq.size() > 0) ? {"; oldest ", cplq[0].str_sc()} : "")
    ));
  endfunction
endclass
