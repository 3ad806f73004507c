// omr_ctx_retry_chk: bound checker of omr_ctx_retry (retry queue of the context cache).
// No push into a full queue, the head is granted only on its request and decided (pop or
// re-park) only while it is in flight, never both, count follows pushes and pops, and the
// valid bits agree with the count.
module omr_ctx_retry_chk #(
    parameter int DEPTH = 8
) (
    input logic                       clk,
    input logic                       rst,
    input logic                       push,
    input logic                       pop,
    input logic                       repark,
    input logic                       head_req,
    input logic                       head_grant,
    input logic                       inflight_reg,
    input logic [$clog2(DEPTH+1)-1:0] cnt_reg,
    input logic [          DEPTH-1:0] v_reg
);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (rst) push |-> 32'(cnt_reg) < DEPTH || pop)
  else $error("omr_ctx_retry_chk: push into a full retry queue");

  a_grant_req :
  assert property (@(posedge clk) disable iff (rst) head_grant |-> head_req)
  else $error("omr_ctx_retry_chk: head granted without a request");

  a_decide_inflight :
  assert property (@(posedge clk) disable iff (rst) (pop || repark) |-> inflight_reg)
  else $error("omr_ctx_retry_chk: head decided while not in flight");

  a_pop_repark :
  assert property (@(posedge clk) disable iff (rst) !(pop && repark))
  else $error("omr_ctx_retry_chk: head popped and re-parked in one cycle");

  a_count_step :
  assert property (@(posedge clk) disable iff (rst) 1'b1 |=> 32'(cnt_reg) == 32'($past(
      cnt_reg
  )) + 32'($past(
      push
  )) - 32'($past(
      pop
  )))
  else $error("omr_ctx_retry_chk: count did not follow pushes and pops");

  a_count_valid :
  assert property (@(posedge clk) disable iff (rst) $countones(v_reg) == 32'(cnt_reg))
  else $error("omr_ctx_retry_chk: valid bits disagree with the count");

endmodule

bind omr_ctx_retry omr_ctx_retry_chk #(
    .DEPTH(DEPTH)
) u_omr_ctx_retry_chk (
    .clk         (clk),
    .rst         (rst),
    .push        (push),
    .pop         (pop),
    .repark      (repark),
    .head_req    (head_req),
    .head_grant  (head_grant),
    .inflight_reg(inflight_reg),
    .cnt_reg     (cnt_reg),
    .v_reg       (v_reg)
);
