// omr_seg_load_chk: bound checker of omr_seg_load (the segmenter's load pipeline).
// The ready queue keeps its entry until taken, one load is in flight at a time, and the
// next-message register is never overwritten before the engine took it.
module omr_seg_load_chk (
    input logic clk,
    input logic rst,
    input logic rq_valid,
    input logic rq_ready,
    input logic ld1_v_reg,
    input logic ld2_v_reg,
    input logic nx_v_reg,
    input logic swap
);

  a_rq_hold :
  assert property (@(posedge clk) disable iff (rst) rq_valid && !rq_ready |=> rq_valid)
  else $error("omr_seg_load_chk: ready queue entry withdrawn");

  a_one_load :
  assert property (@(posedge clk) disable iff (rst) rq_ready |-> !ld1_v_reg && !ld2_v_reg)
  else $error("omr_seg_load_chk: a load started while one is in flight");

  a_nx_free :
  assert property (@(posedge clk) disable iff (rst) ld2_v_reg |-> !nx_v_reg || swap)
  else $error("omr_seg_load_chk: next-message register overwritten");

endmodule

bind omr_seg_load omr_seg_load_chk u_omr_seg_load_chk (
    .clk      (clk),
    .rst      (rst),
    .rq_valid (rq_valid),
    .rq_ready (rq_ready),
    .ld1_v_reg(ld1_v_reg),
    .ld2_v_reg(ld2_v_reg),
    .nx_v_reg (nx_v_reg),
    .swap     (swap)
);
