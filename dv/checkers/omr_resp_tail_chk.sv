// omr_resp_tail_chk: bound checker of omr_resp_tail (responder tail).
// A packet retires only with both its tail entry and its result; context writes are pushed
// only with room; a suppressed packet sends nothing; outputs are pushed into their buffers
// only with room.
module omr_resp_tail_chk (
    input logic clk,
    input logic rst,
    input logic go,
    input logic tl_v,
    input logic dn_v,
    input logic d_supp,
    input logic m_wq_push,
    input logic m_wq_ready,
    input logic need_ack,
    input logic need_cqe,
    input logic need_err,
    input logic ack_s_ready,
    input logic cqe_s_ready,
    input logic er_s_ready
);

  a_pair :
  assert property (@(posedge clk) disable iff (rst) go |-> tl_v && dn_v)
  else $error("omr_resp_tail_chk: retirement without tail entry and result");

  a_wq_room :
  assert property (@(posedge clk) disable iff (rst) m_wq_push |-> m_wq_ready)
  else $error("omr_resp_tail_chk: context write pushed without room");

  a_supp_quiet :
  assert property (@(posedge clk) disable iff (rst)
      go && d_supp |-> !need_ack && !need_cqe && !need_err && !m_wq_push)
  else $error("omr_resp_tail_chk: suppressed packet acts");

  a_out_room :
  assert property (@(posedge clk) disable iff (rst)
      go |-> (!need_ack || ack_s_ready) && (!need_cqe || cqe_s_ready) && (!need_err || er_s_ready))
  else $error("omr_resp_tail_chk: output pushed without room");

endmodule

bind omr_resp_tail omr_resp_tail_chk u_omr_resp_tail_chk (
    .clk        (clk),
    .rst        (rst),
    .go         (go),
    .tl_v       (tl_v),
    .dn_v       (dn_v),
    .d_supp     (d_supp),
    .m_wq_push  (m_wq_push),
    .m_wq_ready (m_wq_ready),
    .need_ack   (need_ack),
    .need_cqe   (need_cqe),
    .need_err   (need_err),
    .ack_s_ready(ack_s_ready),
    .cqe_s_ready(cqe_s_ready),
    .er_s_ready (er_s_ready)
);
