// omr_resp_cls_chk: bound checker of omr_resp_cls (responder classify stage).
// The response tag FIFO never refuses a tag; the classified-packet channel holds its payload
// until taken; a stalled packet is never offered; the forwarding-state bypass only joins
// packets of one entry.
module omr_resp_cls_chk (
    input logic        clk,
    input logic        rst,
    input logic        rsp_rd,
    input logic        tq_s_ready,
    input logic        m_pk_valid,
    input logic        m_pk_ready,
    input logic [ 1:0] m_pk_act,
    input logic [23:0] m_pk_psn,
    input logic        m_pk_ack_en,
    input logic [23:0] m_pk_ack_psn,
    input logic [ 7:0] m_pk_ack_syn,
    input logic        m_pk_fail,
    input logic        c1_valid_reg,
    input logic        c1_stall,
    input logic        c0_byp,
    input logic        c1_go
);

  a_tag_room :
  assert property (@(posedge clk) disable iff (rst) rsp_rd |-> tq_s_ready)
  else $error("omr_resp_cls_chk: context response tag lost (tag FIFO full)");

  a_pk_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_pk_valid && !m_pk_ready |=> m_pk_valid &&
      $stable(
      {m_pk_act, m_pk_psn, m_pk_ack_en, m_pk_ack_psn, m_pk_ack_syn, m_pk_fail}
  ))
  else $error("omr_resp_cls_chk: classified packet withdrawn or changed before taken");

  a_stall :
  assert property (@(posedge clk) disable iff (rst) m_pk_valid |-> c1_valid_reg && !c1_stall)
  else $error("omr_resp_cls_chk: packet offered while C1 waits");

  a_bypass :
  assert property (@(posedge clk) disable iff (rst) c0_byp |-> c1_go)
  else $error("omr_resp_cls_chk: bypass from a packet that does not leave C1");

  a_fail_no_place :
  assert property (@(posedge clk) disable iff (rst) m_pk_valid && m_pk_fail |-> m_pk_act == 2'd0)
  else $error("omr_resp_cls_chk: refused packet is placed");

endmodule

bind omr_resp_cls omr_resp_cls_chk u_omr_resp_cls_chk (
    .clk         (clk),
    .rst         (rst),
    .rsp_rd      (rsp_rd),
    .tq_s_ready  (u_tagq.s_ready),
    .m_pk_valid  (m_pk_valid),
    .m_pk_ready  (m_pk_ready),
    .m_pk_act    (m_pk_act),
    .m_pk_psn    (m_pk_psn),
    .m_pk_ack_en (m_pk_ack_en),
    .m_pk_ack_psn(m_pk_ack_psn),
    .m_pk_ack_syn(m_pk_ack_syn),
    .m_pk_fail   (m_pk_fail),
    .c1_valid_reg(c1_valid_reg),
    .c1_stall    (c1_stall),
    .c0_byp      (c0_byp),
    .c1_go       (c1_go)
);
