// omr_resp_tail_chk: bound checker of omr_resp_tail (responder tail).
// A packet retires only with both its tail entry and its result; context writes are pushed
// only with room; a suppressed packet sends nothing; outputs are pushed into their buffers
// only with room. Deferred completions: a record is appended only while the pool takes it
// (classify's credits guarantee a free slot); no packet retires while the release walker runs;
// the walker's buffer never takes a response while full; a release never ends with a
// dequeue response outstanding.
module omr_resp_tail_chk (
    input logic       clk,
    input logic       rst,
    input logic       go,
    input logic       tl_v,
    input logic       dn_v,
    input logic       d_supp,
    input logic       m_wq_push,
    input logic       m_wq_ready,
    input logic       need_ack,
    input logic       need_cqe,
    input logic       need_err,
    input logic       ack_s_ready,
    input logic       cqe_s_ready,
    input logic       er_s_ready,
    input logic       need_enq,
    input logic       enq_ready,
    input logic       wk_busy,
    input logic       wb_s_valid,
    input logic       wb_s_ready,
    input logic       rsp_valid,
    input logic [1:0] wk_out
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

  a_enq_room :
  assert property (@(posedge clk) disable iff (rst) go && need_enq |-> enq_ready)
  else $error("omr_resp_tail_chk: deferred-completion record appended to a full pool");

  a_walk_alone :
  assert property (@(posedge clk) disable iff (rst) wk_busy |-> !go)
  else $error("omr_resp_tail_chk: packet retired while the release walker runs");

  a_walk_buf :
  assert property (@(posedge clk) disable iff (rst) wb_s_valid |-> wb_s_ready)
  else $error("omr_resp_tail_chk: released record lost (walker buffer full)");

  a_walk_rsp :
  assert property (@(posedge clk) disable iff (rst) rsp_valid |-> wk_busy && wk_out != 2'd0)
  else $error("omr_resp_tail_chk: pool response without an outstanding dequeue");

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
    .er_s_ready (er_s_ready),
    .need_enq   (need_enq),
    .enq_ready  (enq_ready),
    .wk_busy    (wk_busy_reg),
    .wb_s_valid (wb_s_valid),
    .wb_s_ready (u_wk_buf.s_ready),
    .rsp_valid  (rsp_valid),
    .wk_out     (wk_out_reg)
);
