// dma_wr_agent: one write client (context write-back or completion). It presents requests with
// random data (the context client mostly 128-byte lines on 128-byte boundaries, the completion
// client mostly 32- or 64-byte records, both also random lengths 1 to 4096 at any address),
// holds each until ready, then sends its data beats packed from lane 0 (lanes past the end
// carry random filler) with random gaps (wd_idle_pct), and checks every completion against
// the oldest accepted request.
class dma_wr_agent extends dma_component;
  virtual omr_dma_wr_if vif;
  dma_scoreboard sb;
  dma_ref_model refm;
  dma_cover cov;
  int client;

  int n_todo;
  int idle_pct = 20;
  int wd_idle_pct = 20;
  int max_out = 8;
  int typical_pct = 50;
  // 1 (+wd_early=1): a request's data may be offered once the request is offered, before it is
  // taken; 0: only after it was taken.
  bit wd_early;

  dma_wr_req cur;
  dma_wr_req dq[$];  // taken (or offered, wd_early), data not all sent
  dma_wr_req cplq[$];  // accepted, completion not seen
  int d_beat;
  bit d_on;
  data_t d_data;
  bit d_last;
  int n_made;
  longint cyc;
  bit [7:0] next_tag;

  function new(string name, int client, dma_scoreboard sb, dma_ref_model refm, dma_cover cov);
    super.new(name);
    this.client = client;
    this.sb     = sb;
    this.refm   = refm;
    this.cov    = cov;
    wd_early    = (plusarg_int("wd_early", 0) != 0);
  endfunction

  function void set_cycle(longint c);
    cyc = c;
  endfunction

  virtual function void reset_state();
    cur = null;
    dq.delete();
    cplq.delete();
    d_beat = 0;
    d_on   = 1'b0;
  endfunction

  virtual function bit busy();
    return cur != null || cplq.size() > 0 || n_made < n_todo;
  endfunction

  virtual function string status();
    return $sformatf(
        "%s: %0d of %0d made, %0d awaiting data, %0d awaiting completion%s",
        name,
        n_made,
        n_todo,
        dq.size(),
        cplq.size(),
        (cplq.size() > 0) ? {", oldest ", cplq[0].str()} : ""
    );
  endfunction

  function int pick_len();
    if (rng.chance(typical_pct)) begin
      if (client == WR_CTX) return 128;
      return rng.chance(50) ? 32 : 64;
    end
    return dma_addr_map::rd_len(rng);
  endfunction

  function dma_wr_req make();
    dma_wr_req       t;
    int              len = pick_len();
    longint unsigned a;
    for (int tries = 0; tries < 8; tries++) begin
      a = dma_addr_map::pick_wr(rng, len);
      if (len == 128 && client == WR_CTX && rng.chance(80)) a = (a / 128) * 128;
      if (refm.wr_free(a, len)) begin
        t = new();
        t.init_wr(name, a, len, cyc);
        t.client = client;
        t.tag    = next_tag++;
        t.data   = new[len];
        foreach (t.data[i]) t.data[i] = rng.next_byte();
        refm.wr_add(t);
        return t;
      end
    end
    return null;
  endfunction

  virtual function void drive(bit in_reset);
    if (in_reset) begin
      vif.req_valid = 1'b0;
      vif.wd_valid  = 1'b0;
      return;
    end
    if (cur == null && n_made < n_todo && cplq.size() < max_out && !rng.chance(idle_pct)) begin
      cur = make();
      if (cur != null) begin
        n_made++;
        if (wd_early) dq.push_back(cur);
      end
    end
    vif.req_valid = (cur != null);
    vif.req_addr  = (cur != null) ? addr_t'(cur.addr) : addr_t'(rng.next64());
    vif.req_len   = (cur != null) ? LEN_W'(cur.len) : LEN_W'(rng.range(1, MAX_LEN));
    vif.req_tag   = (cur != null) ? cur.tag : rng.next_byte();
    if (!d_on && dq.size() > 0 && !rng.chance(wd_idle_pct)) begin
      d_on   = 1'b1;
      d_data = dq[0].beat(d_beat, rng.beat());
      d_last = (d_beat == dq[0].n_beats() - 1);
    end
    vif.wd_valid = d_on;
    vif.wd_data  = d_on ? d_data : rng.beat();
    vif.wd_last  = d_on ? d_last : rng.chance(50);
  endfunction

  virtual function void sample ();
    dma_wr_req t;
    if (vif.req_valid && vif.req_ready) begin
      cur.accept_cycle = cyc;
      cov.range_shape(name, cur.addr, cur.len);
      if (!wd_early) dq.push_back(cur);
      else if (dq.size() == 0 || dq[dq.size()-1] != cur || (dq[0] == cur && d_beat > 0))
        cov.hit({name, "_data_before_request"});
      cplq.push_back(cur);
      sb.wr_accepted[client]++;
      cur = null;
    end
    if (vif.wd_valid && vif.wd_ready) begin
      d_on = 1'b0;
      d_beat++;
      if (d_beat == dq[0].n_beats()) begin
        void'(dq.pop_front());
        d_beat = 0;
      end
    end
    if (vif.cpl_valid) begin
      if (!check(cplq.size() > 0, "completion with no request outstanding")) return;
      t = cplq.pop_front();
      void'(check(
          dq.size() == 0 || dq[0] != t,
          $sformatf(
              "%s: completed before all its data beats were sent", t.str())
      ));
      sb.check_wr_done(t, t.tag, vif.cpl_tag, vif.cpl_err);
      sb.n_wr_checked[client]++;
    end
  endfunction

  virtual function void end_check();
    void'(check(
        cplq.size() == 0 && cur == null,
        $sformatf(
            "%0d write requests never completed%s",
            cplq.size(),
            (cplq.size() > 0) ? {"; oldest ", cplq[0].str()} : "")
    ));
  endfunction
endclass
