// dma_rd_agent: one read client (descriptor, context cache or key unit). It presents random
// requests (dma_addr_map: lengths 1 to 4096, unaligned, crossing 1 KB and 4 KB boundaries) or
// the directed ones a test queued, holds each until ready, keeps at most max_out accepted
// requests without their last response beat, and takes response beats with a random ready
// (rdy_pct). Response beats belong to the oldest accepted request (request order per client);
// at a request's last beat the scoreboard checks them all.
class dma_rd_agent extends dma_component;
  virtual omr_dma_rd_if       vif;
  dma_scoreboard              sb;
  dma_ref_model               refm;
  dma_cover                   cov;
  int                         client;

  int                         n_todo;
  int                         idle_pct                                                       = 20;
  int                         rdy_pct                                                        = 70;
  int                         max_out                                                        = 12;
  int                         len_fixed;  // 0: random lengths
  int                         short_max;  // > 0: random lengths 1 .. short_max
  bit                         aligned;  // with len_fixed: start on a len_fixed boundary

  dma_rd_req                  directed                                                  [$];
  dma_rd_req                  cur;
  dma_rd_req                  outq                                                      [$];
  data_t                      rd_d                                                      [$];
  bit                         rd_e                                                      [$];
  bit                         rd_l                                                      [$];
  logic                 [7:0] rd_g                                                      [$];
  int                         n_made;
  longint                     cyc;
  bit                   [7:0] next_tag;

  function new(string name, int client, dma_scoreboard sb, dma_ref_model refm, dma_cover cov);
    super.new(name);
    this.client = client;
    this.sb     = sb;
    this.refm   = refm;
    this.cov    = cov;
  endfunction

  function void set_cycle(longint c);
    cyc = c;
  endfunction

  virtual function void reset_state();
    cur = null;
    outq.delete();
    directed.delete();
    rd_d.delete();
    rd_e.delete();
    rd_l.delete();
    rd_g.delete();
  endfunction

  virtual function bit busy();
    return cur != null || outq.size() > 0 || n_made < n_todo || directed.size() > 0;
  endfunction

  virtual function string status();
    return $sformatf(
        "%s: %0d of %0d made, %0d awaiting response%s",
        name,
        n_made,
        n_todo,
        outq.size(),
        (outq.size() > 0) ? {", oldest ", outq[0].str()} : ""
    );
  endfunction

  function dma_rd_req make();
    dma_rd_req       t;
    int              len;
    longint unsigned a;
    if (directed.size() > 0) begin
      t = directed[0];
      if (!refm.rd_free(t.addr, t.len)) return null;
      void'(directed.pop_front());
      t.init(name, t.addr, t.len, 1'b0, cyc);
    end else begin
      if (n_made >= n_todo) return null;
      len = (len_fixed > 0) ?
          len_fixed : (short_max > 0) ? int'(rng.range(1, short_max)) : dma_addr_map::rd_len(rng);
      for (int tries = 0; tries < 8; tries++) begin
        a = dma_addr_map::pick_rd(rng, len);
        if (len_fixed > 0 && aligned) a = (a / longint'(len_fixed)) * longint'(len_fixed);
        if (refm.rd_free(a, len)) begin
          t = new();
          t.init(name, a, len, 1'b0, cyc);
          break;
        end
      end
      if (t == null) return null;
      n_made++;
    end
    t.client = client;
    t.tag    = next_tag++;
    refm.rd_add(t);
    return t;
  endfunction

  virtual function void drive(bit in_reset);
    if (in_reset) begin
      vif.req_valid = 1'b0;
      vif.rsp_ready = 1'b0;
      return;
    end
    if (cur == null && outq.size() < max_out && !rng.chance(idle_pct)) cur = make();
    vif.req_valid = (cur != null);
    vif.req_addr  = (cur != null) ? addr_t'(cur.addr) : addr_t'(rng.next64());
    vif.req_len   = (cur != null) ? LEN_W'(cur.len) : LEN_W'(rng.range(1, MAX_LEN));
    vif.req_tag   = (cur != null) ? cur.tag : rng.next_byte();
    vif.rsp_ready = rng.chance(rdy_pct);
  endfunction

  virtual function void sample ();
    dma_rd_req t;
    if (vif.req_valid && vif.req_ready) begin
      cur.accept_cycle = cyc;
      cov.range_shape(name, cur.addr, cur.len);
      outq.push_back(cur);
      cur = null;
    end
    if (vif.rsp_valid && vif.rsp_ready) begin
      if (!check(outq.size() > 0, "response beat with no request outstanding")) return;
      rd_d.push_back(vif.rsp_data);
      rd_e.push_back(vif.rsp_err);
      rd_l.push_back(vif.rsp_last);
      rd_g.push_back(vif.rsp_tag);
      if (vif.rsp_last || rd_d.size() > MAX_LEN / KEEP_W) begin
        t = outq.pop_front();
        sb.check_rd(t, rd_d, rd_e, rd_l, rd_g);
        rd_d.delete();
        rd_e.delete();
        rd_l.delete();
        rd_g.delete();
      end
    end
  endfunction

  virtual function void end_check();
    void'(check(
        outq.size() == 0 && cur == null,
        $sformatf(
            "%0d requests never answered%s",
            outq.size(),
            (outq.size() > 0) ? {"; oldest ", outq[0].str()} : "")
    ));
  endfunction
endclass
