// omr_resp_eng_chk: bound checker of omr_resp_eng (responder placement engine).
// A block arrives only while one is awaited (a packet's WQE block, or the control block of a
// released Write-with-immediate record); request-info and tail entries are pushed only with
// room. The request registers and credits are checked by omr_resp_eng_req_chk.
module omr_resp_eng_chk (
    input logic       clk,
    input logic       rst,
    input logic       s_rrsp_valid,
    input logic [3:0] st_reg,
    input logic       m_ri_push,
    input logic       m_ri_ready,
    input logic       m_tl_push,
    input logic       m_tl_ready
);

  localparam logic [3:0] E_BLK = 4'd1;
  localparam logic [3:0] E_DCW = 4'd13;

  a_block_due :
  assert property (@(posedge clk) disable iff (rst) s_rrsp_valid |-> st_reg == E_BLK || st_reg == E_DCW)
  else $error("omr_resp_eng_chk: RQ block returned while none is awaited");

  a_ri_room :
  assert property (@(posedge clk) disable iff (rst) m_ri_push |-> m_ri_ready)
  else $error("omr_resp_eng_chk: request info pushed without room");

  a_tl_room :
  assert property (@(posedge clk) disable iff (rst) m_tl_push |-> m_tl_ready)
  else $error("omr_resp_eng_chk: tail entry pushed without room");

endmodule

bind omr_resp_eng omr_resp_eng_chk u_omr_resp_eng_chk (
    .clk         (clk),
    .rst         (rst),
    .s_rrsp_valid(s_rrsp_valid),
    .st_reg      (st_reg),
    .m_ri_push   (m_ri_push),
    .m_ri_ready  (m_ri_ready),
    .m_tl_push   (m_tl_push),
    .m_tl_ready  (m_tl_ready)
);
