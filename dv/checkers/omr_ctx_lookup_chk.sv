// omr_ctx_lookup_chk: bound checker of omr_ctx_lookup (tags, line state and decisions).
// One decision per request (one-hot); a qid matches at most one line of its set; no set has
// two fills in flight; the decision stage never updates a line in FILL; a drain ends only on
// a FILL line and a write-back completion clears only a waiting line's wait bit; a restart
// starts a fill only in a set without one; the dmq enqueue names a WAIT or FILL line.
module omr_ctx_lookup_chk #(
    parameter int SET_W = 7,
    parameter int WAY_W = 2
) (
    input logic                            clk,
    input logic                            rst,
    input logic                            u_valid_reg,
    input logic                            u_rs,
    input logic [                     9:0] dec,
    input logic [          (1<<WAY_W)-1:0] v_hit,
    input logic [          (1<<WAY_W)-1:0] v_pend,
    input logic [          (1<<WAY_W)-1:0] v_fill,
    input logic [2*(1<<(SET_W+WAY_W))-1:0] st_flat,
    input logic [  (1<<(SET_W+WAY_W))-1:0] wbw_flat,
    input logic                            upd_en,
    input logic [         SET_W+WAY_W-1:0] upd_line,
    input logic                            term_valid,
    input logic [         SET_W+WAY_W-1:0] term_line,
    input logic                            wbc_clr_valid,
    input logic [         SET_W+WAY_W-1:0] wbc_clr_line,
    input logic                            d_restart,
    input logic                            enq_valid,
    input logic [         SET_W+WAY_W-1:0] enq_line
);

  localparam int WAYS = 1 << WAY_W;
  localparam int SETS = 1 << SET_W;
  localparam logic [1:0] ST_WAIT = 2'd2;
  localparam logic [1:0] ST_FILL = 2'd3;

  function automatic logic [1:0] st(input logic [SET_W+WAY_W-1:0] line);
    return st_flat[2*line+:2];
  endfunction

  a_one_decision :
  assert property (@(posedge clk) disable iff (rst) $onehot0(dec))
  else $error("omr_ctx_lookup_chk: more than one decision for one request");

  // A restart finds nothing to do when its set was started meanwhile; any other request is
  // always decided.
  a_decided :
  assert property (@(posedge clk) disable iff (rst) u_valid_reg && !u_rs |-> dec != 0)
  else $error("omr_ctx_lookup_chk: request without a decision");

  a_one_line :
  assert property (@(posedge clk) disable iff (rst) u_valid_reg |-> $onehot0(v_hit | v_pend))
  else $error("omr_ctx_lookup_chk: qid matches two lines of its set");

  a_upd_not_fill :
  assert property (@(posedge clk) disable iff (rst) upd_en |-> st(upd_line) != ST_FILL)
  else $error("omr_ctx_lookup_chk: decision updated a line in FILL");

  a_term_fill :
  assert property (@(posedge clk) disable iff (rst) term_valid |-> st(term_line) == ST_FILL)
  else $error("omr_ctx_lookup_chk: drain ended on a line not in FILL");

  a_wbc_wait :
  assert property (@(posedge clk) disable iff (rst) wbc_clr_valid |-> st(
      wbc_clr_line
  ) == ST_WAIT && wbw_flat[wbc_clr_line])
  else $error("omr_ctx_lookup_chk: write-back wait cleared on a line not waiting for it");

  a_restart_slot :
  assert property (@(posedge clk) disable iff (rst) d_restart |-> v_fill == 0)
  else $error("omr_ctx_lookup_chk: restart in a set with a fill in flight");

  a_enq_pending :
  assert property (@(posedge clk) disable iff (rst) enq_valid |-> st(
      enq_line
  ) == ST_WAIT || st(
      enq_line
  ) == ST_FILL)
  else $error("omr_ctx_lookup_chk: request queued on a line that waits for no fill");

  generate
    for (genvar s = 0; s < SETS; s++) begin : g_set
      logic [WAYS-1:0] fills;
      for (genvar w = 0; w < WAYS; w++) begin : g_way
        assign fills[w] = (st_flat[2*(s*WAYS+w)+:2] == ST_FILL);
      end
      a_one_fill :
      assert property (@(posedge clk) disable iff (rst) $onehot0(fills))
      else $error("omr_ctx_lookup_chk: two fills in flight in set %0d", s);
    end
  endgenerate

endmodule

bind omr_ctx_lookup omr_ctx_lookup_chk #(
    .SET_W(SET_W),
    .WAY_W(WAY_W)
) u_omr_ctx_lookup_chk (
    .clk(clk),
    .rst(rst),
    .u_valid_reg(u_valid_reg),
    .u_rs(u_rs),
    .dec({
      d_hit,
      d_merge,
      d_alloc_rw,
      d_alloc_inst,
      d_flush_dirty,
      d_inv,
      d_rsp,
      d_dbg,
      d_restart,
      d_park
    }),
    .v_hit(v_hit),
    .v_pend(v_pend),
    .v_fill(v_fill),
    .st_flat(st_flat),
    .wbw_flat(wbw_flat),
    .upd_en(upd_en),
    .upd_line(upd_line),
    .term_valid(term_valid),
    .term_line(term_line),
    .wbc_clr_valid(wbc_clr_valid),
    .wbc_clr_line(wbc_clr_line),
    .d_restart(d_restart),
    .enq_valid(enq_valid),
    .enq_line(enq_line)
);
