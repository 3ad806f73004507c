// ctx_traffic: random traffic profile of one client: operation weights, the qids it draws from
// (a pool with an optional hot subset), write-mask styles and the share of idle cycles.
class ctx_traffic;
  // Weights, indexed by OMR_CTX_OP_* (READ, WRITE, INSTALL, FLUSH, INVAL, DBG_WAY).
  int w_op[6];
  int qids[$];
  int hot_n;  // the first hot_n qids of the pool are hot
  int hot_pct;  // share of requests to hot qids
  int idle_pct;  // cycles without a new request, when one could be presented
  // Mask styles: random density, all bytes, one field group, one byte, none, byte range
  int w_mask[6];

  function new();
    w_op     = '{40, 35, 8, 6, 6, 5};
    hot_n    = 0;
    hot_pct  = 0;
    idle_pct = 10;
    w_mask   = '{40, 15, 20, 10, 5, 10};
  endfunction

  function void set_ops(int rd, int wr, int inst, int fl, int inv, int dbg);
    w_op = '{rd, wr, inst, fl, inv, dbg};
  endfunction

  function int pick_qid(ctx_rng rng);
    if (hot_n > 0 && hot_n < qids.size() && rng.pct(hot_pct)) return qids[rng.range(0, hot_n-1)];
    return qids[rng.range(0, qids.size()-1)];
  endfunction

  // Byte ranges of the context field groups (omr_defs.vh: static, requester TX, requester RX,
  // responder, error).
  static function bit [127:0] group_mask(int g);
    bit [127:0] m;
    m = '0;
    case (g)
      0: for (int b = 0; b <= 55; b++) m[b] = 1'b1;
      1: for (int b = `OMR_CX_REQTX_LO; b <= `OMR_CX_REQTX_HI; b++) m[b] = 1'b1;
      2: for (int b = `OMR_CX_REQRX_LO; b <= `OMR_CX_REQRX_HI; b++) m[b] = 1'b1;
      3: begin
        for (int b = `OMR_CX_RESP_LO; b <= `OMR_CX_RESP_HI; b++) m[b] = 1'b1;
        m[126] = 1'b1;
        m[127] = 1'b1;
      end
      default: for (int b = `OMR_CX_ERR_LO; b <= `OMR_CX_ERR_HI; b++) m[b] = 1'b1;
    endcase
    return m;
  endfunction

  function bit [127:0] pick_mask(ctx_rng rng);
    bit [127:0] m;
    int         style;
    int         d;
    int         lo;
    int         hi;
    style = rng.pick(w_mask);
    m     = '0;
    case (style)
      0: begin
        d = rng.range(5, 95);
        for (int b = 0; b < 128; b++) m[b] = rng.pct(d);
      end
      1: m = '1;
      2: m = group_mask(rng.range(0, 4));
      3: m[rng.range(0, 127)] = 1'b1;
      4: m = '0;
      default: begin
        lo = rng.range(0, 127);
        hi = rng.range(lo, 127);
        for (int b = lo; b <= hi; b++) m[b] = 1'b1;
      end
    endcase
    return m;
  endfunction
endclass
