// omr_resp_eng_chk: bound checker of omr_resp_eng (responder placement engine).
// Placement-result credits stay within RPLR_D and a request is issued only with two credits;
// one RQ block request at a time, and a block arrives only while one is awaited; request-info
// and tail entries are pushed only with room; the rpl output register holds until taken.
module omr_resp_eng_chk #(
    parameter int RPLR_D = 8
) (
    input logic                          clk,
    input logic                          rst,
    input logic [$clog2(RPLR_D + 1)-1:0] crd_reg,
    input logic                          rpl_load,
    input logic                          rreq_load,
    input logic                          rreq_v_reg,
    input logic                          s_rrsp_valid,
    input logic [                   3:0] st_reg,
    input logic                          m_ri_push,
    input logic                          m_ri_ready,
    input logic                          m_tl_push,
    input logic                          m_tl_ready,
    input logic                          m_rpl_valid,
    input logic                          m_rpl_ready
);

  localparam logic [3:0] E_BLK = 4'd1;

  a_crd_max :
  assert property (@(posedge clk) disable iff (rst) 32'(crd_reg) <= RPLR_D)
  else $error("omr_resp_eng_chk: credits above RPLR_D (returned twice)");

  a_crd_take :
  assert property (@(posedge clk) disable iff (rst) rpl_load |-> crd_reg >= 2)
  else $error("omr_resp_eng_chk: placement request without two credits");

  a_one_block :
  assert property (@(posedge clk) disable iff (rst) rreq_load |-> !rreq_v_reg)
  else $error("omr_resp_eng_chk: second RQ block request while one is outstanding");

  a_block_due :
  assert property (@(posedge clk) disable iff (rst) s_rrsp_valid |-> st_reg == E_BLK)
  else $error("omr_resp_eng_chk: RQ block returned while none is awaited");

  a_ri_room :
  assert property (@(posedge clk) disable iff (rst) m_ri_push |-> m_ri_ready)
  else $error("omr_resp_eng_chk: request info pushed without room");

  a_tl_room :
  assert property (@(posedge clk) disable iff (rst) m_tl_push |-> m_tl_ready)
  else $error("omr_resp_eng_chk: tail entry pushed without room");

  a_rpl_slot :
  assert property (@(posedge clk) disable iff (rst) rpl_load |-> !m_rpl_valid || m_rpl_ready)
  else $error("omr_resp_eng_chk: placement request register overwritten before taken");

endmodule

bind omr_resp_eng omr_resp_eng_chk #(
    .RPLR_D(RPLR_D)
) u_omr_resp_eng_chk (
    .clk         (clk),
    .rst         (rst),
    .crd_reg     (crd_reg),
    .rpl_load    (rpl_load),
    .rreq_load   (rreq_load),
    .rreq_v_reg  (rreq_v_reg),
    .s_rrsp_valid(s_rrsp_valid),
    .st_reg      (st_reg),
    .m_ri_push   (m_ri_push),
    .m_ri_ready  (m_ri_ready),
    .m_tl_push   (m_tl_push),
    .m_tl_ready  (m_tl_ready),
    .m_rpl_valid (m_rpl_valid),
    .m_rpl_ready (m_rpl_ready)
);
