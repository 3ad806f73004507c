// ctx_client_agent: driver and monitor of one client port. It presents a request only while
// its outstanding requests plus the presented one fit its credit (the response space it
// reserved), holds it until accepted, and takes each response by its tag: a response whose
// tag has no outstanding request of this client is a phantom and fails the test. Requests come
// from a queue the test fills (directed, first) or from the traffic profile (random).
class ctx_client_agent;
  int                       id;
  virtual omr_ctx_client_if vif;
  ctx_rng                   rng;
  ctx_scoreboard            sb;
  ctx_traffic               tr;
  int                       credit;
  ctx_op                    by_tag      [256];
  int                       n_out;
  ctx_op                    directed    [  $];
  int                       random_left;
  ctx_op                    cur;
  bit                       paused;
  longint                   n_issued;
  longint                   n_rsp;

  function new(int id, ctx_rng rng, ctx_scoreboard sb);
    this.id  = id;
    this.rng = rng;
    this.sb  = sb;
    tr       = new();
    credit   = 8;
  endfunction

  function bit idle();
    return cur == null && directed.size() == 0 && random_left == 0 && n_out == 0;
  endfunction

  function ctx_op push(bit [OP_W-1:0] op, int qid, bit [1023:0] wdata = '0, bit [127:0] wmask = '0);
    ctx_op o;
    o        = new();
    o.client = id;
    o.op     = op;
    o.qid    = qid;
    o.wdata  = wdata;
    o.wmask  = wmask;
    directed.push_back(o);
    return o;
  endfunction

  function ctx_op make_random();
    ctx_op o;
    int    k;
    o        = new();
    o.client = id;
    k        = rng.pick(tr.w_op);
    if (k < 0) k = 0;
    o.op = OP_W'(k);
    if (o.op == `OMR_CTX_OP_DBG_WAY) begin
      o.qid = (rng.range(0, NSETS - 1) << WAY_W) | rng.range(0, CTX_WAYS - 1);
    end else begin
      o.qid = tr.pick_qid(rng);
    end
    // Fields the operation ignores carry random values: the DUT must not use them.
    o.wdata = rng.line();
    o.wmask = (o.op == `OMR_CTX_OP_WRITE) ? tr.pick_mask(rng) : rng.bits128();
    return o;
  endfunction

  function int free_tag();
    int start;
    start = rng.range(0, 255);
    for (int i = 0; i < 256; i++) begin
      int t;
      t = (start + i) % 256;
      if (by_tag[t] == null) return t;
    end
    return -1;
  endfunction

  function void reset();
    cur = null;
    foreach (by_tag[t]) by_tag[t] = null;
    n_out = 0;
    directed.delete();
    random_left = 0;
  endfunction

  function void drive(bit in_reset);
    int t;
    vif.credit = credit;
    if (in_reset) begin
      vif.req_valid = 1'b0;
      return;
    end
    if (cur == null && !paused && n_out < credit) begin
      if (directed.size() > 0) begin
        cur = directed.pop_front();
      end else if (random_left > 0 && !rng.pct(tr.idle_pct)) begin
        cur = make_random();
        random_left--;
      end
      if (cur != null) begin
        t         = free_tag();
        cur.tag   = 8'(t);
        by_tag[t] = cur;
      end
    end
    if (cur != null) begin
      vif.req_valid = 1'b1;
      vif.req_qid   = QID_W'(cur.qid);
      vif.req_op    = cur.op;
      vif.req_tag   = cur.tag;
      vif.req_wdata = cur.wdata;
      vif.req_wmask = cur.wmask;
    end else begin
      vif.req_valid = 1'b0;
      vif.req_qid   = QID_W'(rng.range(0, 32767));
      vif.req_op    = OP_W'(rng.range(0, 7));
      vif.req_tag   = 8'(rng.range(0, 255));
      vif.req_wdata = rng.line();
      vif.req_wmask = rng.bits128();
    end
  endfunction

  // Returns 1 when a request was accepted at this edge.
  function bit sample_req(longint cyc);
    if (cur != null && vif.req_valid && vif.req_ready) begin
      sb.on_accept(cur, cyc);
      n_out++;
      n_issued++;
      cur = null;
      return 1;
    end
    return 0;
  endfunction

  // Returns 1 when a response arrived at this edge.
  function bit sample_rsp(longint cyc);
    ctx_op o;
    if (vif.rsp_valid !== 1'b1) return 0;
    o = by_tag[vif.rsp_tag];
    if (o == null || o == cur) begin
      ctx_report::fail($sformatf(
                       "client %s: response with tag %0d, no such request outstanding",
                       client_name(
                           id
                       ),
                       vif.rsp_tag
                       ));
      return 1;
    end
    o.rsp_cycle         = cyc;
    o.rsp_data          = vif.rsp_data;
    o.rsp_err           = vif.rsp_err;
    o.rsp_info          = vif.rsp_info;
    by_tag[vif.rsp_tag] = null;
    n_out--;
    n_rsp++;
    sb.on_response(o);
    return 1;
  endfunction
endclass
