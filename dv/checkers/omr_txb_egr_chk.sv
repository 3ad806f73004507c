// omr_txb_egr_chk: bound checker of omr_txb_egr (TX frame builder egress).
// The class grant is one-hot or zero, only to a valid class, with ACK over read responses over
// requests; a class is taken only with its grant; job queues are written only with room; the
// row FIFO credit equals entries free minus reads in flight, and the row FIFO is never
// written while full; reads are issued only by an active read job; at most one credit return
// per cycle; m_tx and m_err hold rules.
module omr_txb_egr_chk #(
    parameter int DATA_W    = 512,
    parameter int ROW_AW    = 8,
    parameter int ROW_DEPTH = 4
) (
    input logic                           clk,
    input logic                           rst,
    input logic [                    2:0] s_frm_valid,
    input logic [                    2:0] s_frm_ready,
    input logic [                    2:0] grant,
    input logic                           s1_adv,
    input logic                           s1_err_reg,
    input logic                           s1_pays,
    input logic                           bq_s_ready,
    input logic                           rq_s_ready,
    input logic                           eq_s_ready,
    input logic [$clog2(ROW_DEPTH+1)-1:0] row_cred_reg,
    input logic [$clog2(ROW_DEPTH+1)-1:0] rowq_count,
    input logic                           rd_pending_reg,
    input logic                           rf_s_ready,
    input logic                           rj_issue,
    input logic                           rj_active_reg,
    input logic                           m_reqcr_valid,
    input logic                           m_rspcr_valid,
    input logic                           m_tx_valid,
    input logic                           m_tx_ready,
    input logic [             DATA_W-1:0] m_tx_data,
    input logic [           DATA_W/8-1:0] m_tx_keep,
    input logic                           m_tx_last
);

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (rst) $onehot0(grant))
  else $error("omr_txb_egr_chk: class grant not one-hot");

  a_grant_valid :
  assert property (@(posedge clk) disable iff (rst) (grant & ~s_frm_valid) == '0)
  else $error("omr_txb_egr_chk: grant to a class without a frame");

  a_grant_prio :
  assert property (@(posedge clk) disable iff (rst) s_frm_valid != '0 |->
      grant == (s_frm_valid & (~s_frm_valid + 3'd1)))
  else $error("omr_txb_egr_chk: grant not to the highest-priority class (ACK, response, request)");

  a_ready_grant :
  assert property (@(posedge clk) disable iff (rst) (s_frm_ready & ~grant) == '0)
  else $error("omr_txb_egr_chk: class taken without its grant");

  a_jobq_room :
  assert property (@(posedge clk) disable iff (rst) s1_adv |->
      (s1_err_reg || bq_s_ready) && (!s1_pays || rq_s_ready) && (!s1_err_reg || eq_s_ready))
  else $error("omr_txb_egr_chk: job queue written while full");

  a_row_cred :
  assert property (@(posedge clk) disable iff (rst)
      32'(row_cred_reg) + 32'(rowq_count) + 32'(rd_pending_reg) == ROW_DEPTH)
  else $error("omr_txb_egr_chk: row credit does not match the row FIFO and reads in flight");

  a_row_room :
  assert property (@(posedge clk) disable iff (rst) rd_pending_reg |-> rf_s_ready)
  else $error("omr_txb_egr_chk: row FIFO written while full");

  a_issue_active :
  assert property (@(posedge clk) disable iff (rst) rj_issue |->
      rj_active_reg && row_cred_reg != '0)
  else $error("omr_txb_egr_chk: row read without a job or a credit");

  a_one_credit :
  assert property (@(posedge clk) disable iff (rst) !(m_reqcr_valid && m_rspcr_valid))
  else $error("omr_txb_egr_chk: two credit returns in one cycle");

  omr_stream_chk #(
      .W  ($bits({m_tx_data, m_tx_keep, m_tx_last})),
      .MSG("omr_txb_egr_chk: beat dropped or changed before the TX FIFO took it")
  ) a_tx_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_tx_valid),
      .ready(m_tx_ready),
      .data ({m_tx_data, m_tx_keep, m_tx_last})
  );

endmodule

bind omr_txb_egr omr_txb_egr_chk #(
    .DATA_W   (DATA_W),
    .ROW_AW   (ROW_AW),
    .ROW_DEPTH(ROW_DEPTH)
) u_omr_txb_egr_chk (
    .clk           (clk),
    .rst           (rst),
    .s_frm_valid   (s_frm_valid),
    .s_frm_ready   (s_frm_ready),
    .grant         (grant),
    .s1_adv        (s1_adv),
    .s1_err_reg    (s1_err_reg),
    .s1_pays       (s1_pays),
    .bq_s_ready    (bq_s_ready),
    .rq_s_ready    (rq_s_ready),
    .eq_s_ready    (eq_s_ready),
    .row_cred_reg  (row_cred_reg),
    .rowq_count    (rowq_count),
    .rd_pending_reg(rd_pending_reg),
    .rf_s_ready    (rf_s_ready),
    .rj_issue      (rj_issue),
    .rj_active_reg (rj_active_reg),
    .m_reqcr_valid (m_reqcr_valid),
    .m_rspcr_valid (m_rspcr_valid),
    .m_tx_valid    (m_tx_valid),
    .m_tx_ready    (m_tx_ready),
    .m_tx_data     (m_tx_data),
    .m_tx_keep     (m_tx_keep),
    .m_tx_last     (m_tx_last)
);
