// omr_ktu_chk: bound checker of the key and translation unit. Output handshakes hold valid and
// payload until ready; reserved output space is never exceeded; the number of clients waiting
// on a walk never exceeds the walk engine's depth; a placement result never carries an error
// without a syndrome.
module omr_ktu_chk #(
    parameter integer NCL       = 4,
    parameter integer KTU_WALKS = 4
) (
    input wire           clk,
    input wire           rst,
    input wire           m_greq_valid,
    input wire           m_greq_ready,
    input wire [   47:0] m_greq_addr,
    input wire [   12:0] m_greq_len,
    input wire           m_grsp_valid,
    input wire           m_grsp_ready,
    input wire [   47:0] m_grsp_addr,
    input wire           m_err_valid,
    input wire           m_err_ready,
    input wire [    7:0] m_err_code,
    input wire           m_rplr_valid,
    input wire           m_rplr_err,
    input wire [    7:0] m_rplr_syn,
    input wire [NCL-1:0] out_push,
    input wire [NCL-1:0] out_in_ready,
    input wire [NCL-1:0] wait_walk_reg,
    input wire           m_dma_rd_valid,
    input wire           m_dma_rd_ready,
    input wire [   47:0] m_dma_rd_addr
);

  a_greq_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_greq_valid && !m_greq_ready |=> m_greq_valid && $stable(
      m_greq_addr
  ) && $stable(
      m_greq_len
  ));
  a_grsp_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_grsp_valid && !m_grsp_ready |=> m_grsp_valid && $stable(
      m_grsp_addr
  ));
  a_err_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_err_valid && !m_err_ready |=> m_err_valid && $stable(
      m_err_code
  ));
  a_dma_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_dma_rd_valid && !m_dma_rd_ready |=> m_dma_rd_valid && $stable(
      m_dma_rd_addr
  ));
  a_out_space :
  assert property (@(posedge clk) disable iff (rst) (out_push & ~out_in_ready) == '0);
  a_walks :
  assert property (@(posedge clk) disable iff (rst) $countones(wait_walk_reg) <= KTU_WALKS);
  a_rplr_syn :
  assert property (@(posedge clk) disable iff (rst)
      m_rplr_valid && m_rplr_err |-> m_rplr_syn != 8'd0);
  a_out_onehot :
  assert property (@(posedge clk) disable iff (rst) $onehot0(out_push));

endmodule

bind omr_ktu omr_ktu_chk #(
    .NCL      (4),
    .KTU_WALKS(KTU_WALKS)
) u_omr_ktu_chk (
    .clk           (clk),
    .rst           (rst),
    .m_greq_valid  (m_greq_valid),
    .m_greq_ready  (m_greq_ready),
    .m_greq_addr   (m_greq_addr),
    .m_greq_len    (m_greq_len),
    .m_grsp_valid  (m_grsp_valid),
    .m_grsp_ready  (m_grsp_ready),
    .m_grsp_addr   (m_grsp_addr),
    .m_err_valid   (m_err_valid),
    .m_err_ready   (m_err_ready),
    .m_err_code    (m_err_code),
    .m_rplr_valid  (m_rplr_valid),
    .m_rplr_err    (m_rplr_err),
    .m_rplr_syn    (m_rplr_syn),
    .out_push      (out_push),
    .out_in_ready  (out_in_ready),
    .wait_walk_reg (wait_walk_reg),
    .m_dma_rd_valid(m_dma_rd_valid),
    .m_dma_rd_ready(m_dma_rd_ready),
    .m_dma_rd_addr (m_dma_rd_addr)
);
