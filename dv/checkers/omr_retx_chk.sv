// omr_retx_chk: bound checker of omr_retx (requester retransmission) at its ports.
// Channel rules on every valid/ready channel, both directions; context writes only of the
// requester RX group; a rewind's message offset is a whole number of 256-byte units (MTU
// multiple); the read-response outputs stay idle; every register access is answered.
`include "omr_defs.vh"

module omr_retx_chk #(
    parameter int QID_W = 15,
    parameter int RXH_W = 8
) (
    input logic                  clk,
    input logic                  rst,
    input logic                  s_ack_valid,
    input logic                  s_ack_ready,
    input logic [`OMR_RPD_W-1:0] s_ack_desc,
    input logic                  s_wrec_valid,
    input logic                  s_wrec_ready,
    input logic [     QID_W-1:0] s_wrec_qid,
    input logic [          23:0] s_wrec_first_psn,
    input logic [          23:0] s_wrec_last_psn,
    input logic                  m_ctx_req_valid,
    input logic                  m_ctx_req_ready,
    input logic [     QID_W-1:0] m_ctx_req_qid,
    input logic [           2:0] m_ctx_req_op,
    input logic [           7:0] m_ctx_req_tag,
    input logic [         127:0] m_ctx_req_wmask,
    input logic                  m_rwd_valid,
    input logic                  m_rwd_ready,
    input logic [     QID_W-1:0] m_rwd_qid,
    input logic [          23:0] m_rwd_psn,
    input logic [          15:0] m_rwd_sq_idx,
    input logic [          31:0] m_rwd_msg_off,
    input logic                  m_kick_valid,
    input logic                  m_kick_ready,
    input logic [     QID_W-1:0] m_kick_qid,
    input logic                  m_cqe_valid,
    input logic                  m_cqe_ready,
    input logic [`OMR_CQR_W-1:0] m_cqe_desc,
    input logic                  m_err_valid,
    input logic                  m_err_ready,
    input logic [     QID_W-1:0] m_err_qid,
    input logic [           7:0] m_err_code,
    input logic                  m_free_valid,
    input logic                  m_free_ready,
    input logic [     RXH_W-1:0] m_free_handle,
    input logic                  m_rtx_valid,
    input logic                  m_sct_valid,
    input logic                  s_reg_valid,
    input logic                  m_reg_ack
);

  a_ack_hold :
  assert property (@(posedge clk) disable iff (rst)
      s_ack_valid && !s_ack_ready |=> s_ack_valid && $stable(
      s_ack_desc
  ))
  else $error("omr_retx_chk: s_ack dropped or changed before ready");

  a_wrec_hold :
  assert property (@(posedge clk) disable iff (rst)
      s_wrec_valid && !s_wrec_ready |=> s_wrec_valid &&
      $stable(
      {s_wrec_qid, s_wrec_first_psn, s_wrec_last_psn}
  ))
  else $error("omr_retx_chk: window record dropped or changed before ready");

  a_wrec_order :
  assert property (@(posedge clk) disable iff (rst)
      s_wrec_valid |-> 24'(s_wrec_last_psn - s_wrec_first_psn) < 24'h800000)
  else $error("omr_retx_chk: window record with its last PSN before its first");

  a_ctx_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_ctx_req_valid && !m_ctx_req_ready |=> m_ctx_req_valid &&
      $stable(
      {m_ctx_req_qid, m_ctx_req_op, m_ctx_req_tag, m_ctx_req_wmask}
  ))
  else $error("omr_retx_chk: context request dropped or changed before ready");

  a_ctx_group :
  assert property (@(posedge clk) disable iff (rst)
      m_ctx_req_valid && m_ctx_req_op == `OMR_CTX_OP_WRITE |->
      m_ctx_req_wmask == (128'h1FFF << `OMR_CX_REQRX_LO))
  else $error("omr_retx_chk: context write outside the requester RX group");

  a_rwd_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_rwd_valid && !m_rwd_ready |=> m_rwd_valid &&
      $stable(
      {m_rwd_qid, m_rwd_psn, m_rwd_sq_idx, m_rwd_msg_off}
  ))
  else $error("omr_retx_chk: rewind dropped or changed before ready");

  a_rwd_off :
  assert property (@(posedge clk) disable iff (rst) m_rwd_valid |-> m_rwd_msg_off[7:0] == 8'd0)
  else $error("omr_retx_chk: rewind offset not a multiple of the MTU");

  a_kick_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_kick_valid && !m_kick_ready |=> m_kick_valid && $stable(
      m_kick_qid
  ))
  else $error("omr_retx_chk: kick dropped or changed before ready");

  a_cqe_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_cqe_valid && !m_cqe_ready |=> m_cqe_valid && $stable(
      m_cqe_desc
  ))
  else $error("omr_retx_chk: CQE request dropped or changed before ready");

  a_cqe_noseq :
  assert property (@(posedge clk) disable iff (rst) m_cqe_valid |-> !m_cqe_desc[`OMR_CQR_SEQ_VALID])
  else $error("omr_retx_chk: requester CQE waits for a scatter (reads are not built)");

  a_err_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_err_valid && !m_err_ready |=> m_err_valid && $stable(
      {m_err_qid, m_err_code}
  ))
  else $error("omr_retx_chk: error report dropped or changed before ready");

  a_free_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_free_valid && !m_free_ready |=> m_free_valid && $stable(
      m_free_handle
  ))
  else $error("omr_retx_chk: frame release dropped or changed before ready");

  a_idle :
  assert property (@(posedge clk) disable iff (rst) !m_rtx_valid && !m_sct_valid)
  else $error("omr_retx_chk: read-response output active");

  a_reg_answer :
  assert property (@(posedge clk) disable iff (rst) s_reg_valid |=> m_reg_ack)
  else $error("omr_retx_chk: register access not answered in the next cycle");

endmodule

bind omr_retx omr_retx_chk #(
    .QID_W(QID_W),
    .RXH_W(RXH_W)
) u_omr_retx_chk (
    .clk             (clk),
    .rst             (rst),
    .s_ack_valid     (s_ack_valid),
    .s_ack_ready     (s_ack_ready),
    .s_ack_desc      (s_ack_desc),
    .s_wrec_valid    (s_wrec_valid),
    .s_wrec_ready    (s_wrec_ready),
    .s_wrec_qid      (s_wrec_qid),
    .s_wrec_first_psn(s_wrec_first_psn),
    .s_wrec_last_psn (s_wrec_last_psn),
    .m_ctx_req_valid (m_ctx_req_valid),
    .m_ctx_req_ready (m_ctx_req_ready),
    .m_ctx_req_qid   (m_ctx_req_qid),
    .m_ctx_req_op    (m_ctx_req_op),
    .m_ctx_req_tag   (m_ctx_req_tag),
    .m_ctx_req_wmask (m_ctx_req_wmask),
    .m_rwd_valid     (m_rwd_valid),
    .m_rwd_ready     (m_rwd_ready),
    .m_rwd_qid       (m_rwd_qid),
    .m_rwd_psn       (m_rwd_psn),
    .m_rwd_sq_idx    (m_rwd_sq_idx),
    .m_rwd_msg_off   (m_rwd_msg_off),
    .m_kick_valid    (m_kick_valid),
    .m_kick_ready    (m_kick_ready),
    .m_kick_qid      (m_kick_qid),
    .m_cqe_valid     (m_cqe_valid),
    .m_cqe_ready     (m_cqe_ready),
    .m_cqe_desc      (m_cqe_desc),
    .m_err_valid     (m_err_valid),
    .m_err_ready     (m_err_ready),
    .m_err_qid       (m_err_qid),
    .m_err_code      (m_err_code),
    .m_free_valid    (m_free_valid),
    .m_free_ready    (m_free_ready),
    .m_free_handle   (m_free_handle),
    .m_rtx_valid     (m_rtx_valid),
    .m_sct_valid     (m_sct_valid),
    .s_reg_valid     (s_reg_valid),
    .m_reg_ack       (m_reg_ack)
);
