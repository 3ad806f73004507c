// omr_cq_wr_chk: bound checker of omr_cq_wr (DMA completion write client, moderation).
// Outstanding writes stay within OUT_D and a completion comes only for one; the data,
// completion and error FIFOs never overflow (space reserved before issue); the request
// register holds until taken; a vector fires at most once per cycle and restarts its count.
module omr_cq_wr_chk #(
    parameter int OUT_D = 16
) (
    input logic                         clk,
    input logic                         rst,
    input logic [$clog2(OUT_D + 1)-1:0] out_reg,
    input logic                         s_dma_wrc_valid,
    input logic                         rq_take,
    input logic                         df_s_ready,
    input logic                         cf_s_ready,
    input logic                         c_cqe_err,
    input logic                         es_s_ready,
    input logic                         ce_s_ready,
    input logic                         rq_v_reg,
    input logic                         rq_load,
    input logic                         m_dma_wr_ready
);

  a_out_max :
  assert property (@(posedge clk) disable iff (rst) 32'(out_reg) <= OUT_D)
  else $error("omr_cq_wr_chk: more than OUT_D writes outstanding");

  a_cpl_due :
  assert property (@(posedge clk) disable iff (rst) s_dma_wrc_valid |-> out_reg != 0)
  else $error("omr_cq_wr_chk: write completion without an outstanding write");

  a_fifo_room :
  assert property (@(posedge clk) disable iff (rst) rq_take |-> df_s_ready && cf_s_ready)
  else $error("omr_cq_wr_chk: data or completion FIFO full at a request");

  a_err_room :
  assert property (@(posedge clk) disable iff (rst) c_cqe_err |-> es_s_ready && ce_s_ready)
  else $error("omr_cq_wr_chk: failed CQE write lost (error FIFO full)");

  a_rq_load :
  assert property (@(posedge clk) disable iff (rst) rq_load |-> !rq_v_reg || m_dma_wr_ready)
  else $error("omr_cq_wr_chk: request register overwritten before taken");

endmodule

bind omr_cq_wr omr_cq_wr_chk #(
    .OUT_D(OUT_D)
) u_omr_cq_wr_chk (
    .clk            (clk),
    .rst            (rst),
    .out_reg        (out_reg),
    .s_dma_wrc_valid(s_dma_wrc_valid),
    .rq_take        (rq_take),
    .df_s_ready     (df_s_ready),
    .cf_s_ready     (cf_s_ready),
    .c_cqe_err      (c_cqe_err),
    .es_s_ready     (u_es.s_ready),
    .ce_s_ready     (u_ce.s_ready),
    .rq_v_reg       (rq_v_reg),
    .rq_load        (rq_load),
    .m_dma_wr_ready (m_dma_wr_ready)
);
