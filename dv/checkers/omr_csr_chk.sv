// omr_csr_chk: bound checker of the register block. Channel handshakes (doorbells, pushes, the
// scheduler entry reset and descriptor cell invalidation, context requests) hold valid and payload
// until ready; at most one downstream channel is driven at a time (the block serves one access
// at a time); a register bus request selects at most one unit block.
module omr_csr_chk #(
    parameter integer QID_W = 15,
    parameter integer NREG  = 7
) (
    input wire             clk,
    input wire             rst,
    input wire             m_sqdb_valid,
    input wire             m_sqdb_ready,
    input wire [QID_W-1:0] m_sqdb_qid,
    input wire [     15:0] m_sqdb_pi,
    input wire             m_push_valid,
    input wire             m_push_ready,
    input wire [QID_W-1:0] m_push_qid,
    input wire [     15:0] m_push_idx,
    input wire             m_cqdb_valid,
    input wire             m_cqdb_ready,
    input wire [     15:0] m_cqdb_cqn,
    input wire             m_sinv_valid,
    input wire             m_sinv_ready,
    input wire [QID_W-1:0] m_sinv_qid,
    input wire             m_dinv_valid,
    input wire             m_dinv_ready,
    input wire [QID_W-1:0] m_dinv_qid,
    input wire             m_ctx_req_valid,
    input wire             m_ctx_req_ready,
    input wire [QID_W-1:0] m_ctx_req_qid,
    input wire [      2:0] m_ctx_req_op,
    input wire [ NREG-1:0] m_reg_valid,
    input wire             s_axil_bvalid,
    input wire             s_axil_bready,
    input wire [      1:0] s_axil_bresp,
    input wire             s_axil_rvalid,
    input wire             s_axil_rready,
    input wire [     31:0] s_axil_rdata
);

  a_sqdb_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_sqdb_valid && !m_sqdb_ready |=> m_sqdb_valid && $stable(
      m_sqdb_qid
  ) && $stable(
      m_sqdb_pi
  ));
  a_push_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_push_valid && !m_push_ready |=> m_push_valid && $stable(
      m_push_qid
  ) && $stable(
      m_push_idx
  ));
  a_cqdb_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_cqdb_valid && !m_cqdb_ready |=> m_cqdb_valid && $stable(
      m_cqdb_cqn
  ));
  a_sinv_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_sinv_valid && !m_sinv_ready |=> m_sinv_valid && $stable(
      m_sinv_qid
  ));
  a_dinv_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_dinv_valid && !m_dinv_ready |=> m_dinv_valid && $stable(
      m_dinv_qid
  ));
  a_ctx_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_ctx_req_valid && !m_ctx_req_ready |=> m_ctx_req_valid && $stable(
      m_ctx_req_qid
  ) && $stable(
      m_ctx_req_op
  ));
  a_one_channel :
  assert property (@(posedge clk) disable iff (rst) $onehot0(
      {
        m_sqdb_valid,
        m_push_valid,
        m_cqdb_valid,
        m_sinv_valid,
        m_dinv_valid,
        m_ctx_req_valid,
        |m_reg_valid
      }
  ));
  a_reg_onehot :
  assert property (@(posedge clk) disable iff (rst) $onehot0(m_reg_valid));
  a_b_hold :
  assert property (@(posedge clk) disable iff (rst)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  a_r_hold :
  assert property (@(posedge clk) disable iff (rst)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ));

endmodule

bind omr_csr omr_csr_chk #(
    .QID_W(QID_W),
    .NREG (NREG)
) u_omr_csr_chk (
    .clk            (clk),
    .rst            (rst),
    .m_sqdb_valid   (m_sqdb_valid),
    .m_sqdb_ready   (m_sqdb_ready),
    .m_sqdb_qid     (m_sqdb_qid),
    .m_sqdb_pi      (m_sqdb_pi),
    .m_push_valid   (m_push_valid),
    .m_push_ready   (m_push_ready),
    .m_push_qid     (m_push_qid),
    .m_push_idx     (m_push_idx),
    .m_cqdb_valid   (m_cqdb_valid),
    .m_cqdb_ready   (m_cqdb_ready),
    .m_cqdb_cqn     (m_cqdb_cqn),
    .m_sinv_valid   (m_sinv_valid),
    .m_sinv_ready   (m_sinv_ready),
    .m_sinv_qid     (m_sinv_qid),
    .m_dinv_valid   (m_dinv_valid),
    .m_dinv_ready   (m_dinv_ready),
    .m_dinv_qid     (m_dinv_qid),
    .m_ctx_req_valid(m_ctx_req_valid),
    .m_ctx_req_ready(m_ctx_req_ready),
    .m_ctx_req_qid  (m_ctx_req_qid),
    .m_ctx_req_op   (m_ctx_req_op),
    .m_reg_valid    (m_reg_valid),
    .s_axil_bvalid  (s_axil_bvalid),
    .s_axil_bready  (s_axil_bready),
    .s_axil_bresp   (s_axil_bresp),
    .s_axil_rvalid  (s_axil_rvalid),
    .s_axil_rready  (s_axil_rready),
    .s_axil_rdata   (s_axil_rdata)
);
