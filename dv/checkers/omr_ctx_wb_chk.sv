// omr_ctx_wb_chk: bound checker of omr_ctx_wb (write-back path of the context cache).
// Table: no allocation when full, a completion only with an entry in flight and carrying the
// head entry's tag, a waiter only on a live entry that is not completing, at most one entry
// per qid (compare one-hot), a write request only for a live entry. Buffer: no push when full.
module omr_ctx_wb_chk #(
    parameter int WB_W  = 5,
    parameter int WBQ_D = 2
) (
    input logic                 clk,
    input logic                 rst,
    input logic                 alloc,
    input logic                 cpl,
    input logic [          7:0] s_dma_wrc_tag,
    input logic [     WB_W-1:0] head_reg,
    input logic [       WB_W:0] cnt_reg,
    input logic [(1<<WB_W)-1:0] v_reg,
    input logic [(1<<WB_W)-1:0] hit_vec,
    input logic                 waiter,
    input logic [     WB_W-1:0] waiter_idx,
    input logic                 m_dma_wr_valid,
    input logic [     WB_W-1:0] iss_reg,
    input logic                 q_push,
    input logic                 q_s_ready
);

  localparam int DEPTH = 1 << WB_W;

  a_alloc_space :
  assert property (@(posedge clk) disable iff (rst) alloc |-> 32'(cnt_reg) < DEPTH || cpl)
  else $error("omr_ctx_wb_chk: write-back table overflow");

  a_cpl_live :
  assert property (@(posedge clk) disable iff (rst) cpl |-> cnt_reg != 0)
  else $error("omr_ctx_wb_chk: write completion with no write-back in flight");

  a_cpl_tag :
  assert property (@(posedge clk) disable iff (rst) cpl |-> s_dma_wrc_tag == 8'(head_reg))
  else $error("omr_ctx_wb_chk: completion tag %0d, oldest write-back %0d", s_dma_wrc_tag, head_reg);

  a_waiter_live :
  assert property (@(posedge clk) disable iff (rst)
      waiter |-> v_reg[waiter_idx] && !(cpl && waiter_idx == head_reg))
  else $error("omr_ctx_wb_chk: waiter on a dead or completing entry");

  a_one_match :
  assert property (@(posedge clk) disable iff (rst) $onehot0(hit_vec))
  else $error("omr_ctx_wb_chk: two write-backs of one qid in flight");

  a_issue_live :
  assert property (@(posedge clk) disable iff (rst) m_dma_wr_valid |-> v_reg[iss_reg])
  else $error("omr_ctx_wb_chk: write request for an entry not in the table");

  a_q_space :
  assert property (@(posedge clk) disable iff (rst) q_push |-> q_s_ready)
  else $error("omr_ctx_wb_chk: evicted line pushed into a full buffer");

endmodule

bind omr_ctx_wb omr_ctx_wb_chk #(
    .WB_W (WB_W),
    .WBQ_D(WBQ_D)
) u_omr_ctx_wb_chk (
    .clk           (clk),
    .rst           (rst),
    .alloc         (alloc),
    .cpl           (cpl),
    .s_dma_wrc_tag (s_dma_wrc_tag),
    .head_reg      (head_reg),
    .cnt_reg       (cnt_reg),
    .v_reg         (v_reg),
    .hit_vec       (hit_vec),
    .waiter        (waiter),
    .waiter_idx    (waiter_idx),
    .m_dma_wr_valid(m_dma_wr_valid),
    .iss_reg       (iss_reg),
    .q_push        (q_push),
    .q_s_ready     (q_s_ready)
);
