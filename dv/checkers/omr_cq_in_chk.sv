// omr_cq_in_chk: bound checker of omr_cq_in (CQE request merge and retirement hold).
// One port granted at a time; a request with SEQ_VALID leaves the hold stage only after its
// scatter has retired (serial compare against the pointer); the output holds until taken.
`include "omr_defs.vh"

module omr_cq_in_chk (
    input logic                  clk,
    input logic                  rst,
    input logic [           2:0] grant,
    input logic                  fifo_m_ready,
    input logic [`OMR_CQR_W-1:0] head,
    input logic [          15:0] retire_reg,
    input logic                  m_req_valid,
    input logic                  m_req_ready,
    input logic [`OMR_CQR_W-1:0] m_req_desc
);

  logic [15:0] seq_dist;
  assign seq_dist = retire_reg - head[`OMR_CQR_SEQ+:16];

  a_grant :
  assert property (@(posedge clk) disable iff (rst) $onehot0(grant))
  else $error("omr_cq_in_chk: arbiter grant not one-hot");

  a_retired :
  assert property (@(posedge clk) disable iff (rst)
      fifo_m_ready && head[`OMR_CQR_SEQ_VALID] |-> seq_dist != 16'd0 && !seq_dist[15])
  else $error("omr_cq_in_chk: CQE request released before its scatter retired");

  a_out_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_req_valid && !m_req_ready |=> m_req_valid && $stable(
      m_req_desc
  ))
  else $error("omr_cq_in_chk: held request dropped or changed before taken");

endmodule

bind omr_cq_in omr_cq_in_chk u_omr_cq_in_chk (
    .clk         (clk),
    .rst         (rst),
    .grant       (grant),
    .fifo_m_ready(fifo_m_ready),
    .head        ({{(`OMR_CQR_W - `OMR_CQR_SEQ_VALID - 1) {1'b0}}, fifo_m_data}),
    .retire_reg  (retire_reg),
    .m_req_valid (m_req_valid),
    .m_req_ready (m_req_ready),
    .m_req_desc  (m_req_desc)
);
