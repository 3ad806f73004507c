// omr_desc_pend_chk: bound checker of omr_desc_pend (pending requests of a cell array).
// Entries stay a compact prefix of the table whose length is the count, add and remove are
// never in one cycle, a remove always finds its entry and an add never finds the table full.
module omr_desc_pend_chk #(
    parameter int DEPTH = 16
) (
    input logic                       clk,
    input logic                       rst,
    input logic [          DEPTH-1:0] v_reg,
    input logic [$clog2(DEPTH+1)-1:0] cnt_reg,
    input logic                       add,
    input logic                       rem,
    input logic                       hit
);

  logic [DEPTH-1:0] prefix;

  assign prefix = (DEPTH'(1) << cnt_reg) - 1'b1;

  a_prefix :
  assert property (@(posedge clk) disable iff (rst)
      (32'(cnt_reg) == DEPTH) ? (v_reg == '1) : (v_reg == prefix))
  else $error("omr_desc_pend_chk: entries %b not a prefix of length %0d", v_reg, cnt_reg);

  a_one_op :
  assert property (@(posedge clk) disable iff (rst) !(add && rem))
  else $error("omr_desc_pend_chk: add and remove in one cycle");

  a_rem_hit :
  assert property (@(posedge clk) disable iff (rst) rem |-> hit)
  else $error("omr_desc_pend_chk: remove without a matching entry");

  a_add_room :
  assert property (@(posedge clk) disable iff (rst) add |-> 32'(cnt_reg) < DEPTH)
  else $error("omr_desc_pend_chk: add into a full table");

endmodule

bind omr_desc_pend omr_desc_pend_chk #(
    .DEPTH(DEPTH)
) u_omr_desc_pend_chk (
    .clk    (clk),
    .rst    (rst),
    .v_reg  (v_reg),
    .cnt_reg(cnt_reg),
    .add    (add),
    .rem    (rem),
    .hit    (hit)
);
