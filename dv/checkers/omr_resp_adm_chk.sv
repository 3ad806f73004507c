// omr_resp_adm_chk: bound checker of omr_resp_adm (responder admission and context port).
// A READ is admitted only while no responder write is queued (the ordering the forwarding
// table relies on) and holds the port until taken; the in-flight count stays within FE_N;
// writes are pushed only while the write queue has room.
module omr_resp_adm_chk #(
    parameter int FE_N = 32
) (
    input logic                      clk,
    input logic                      rst,
    input logic                      adm_go,
    input logic                      wq_m_valid,
    input logic                      rd_hold_reg,
    input logic                      m_ctx_req_ready,
    input logic [$clog2(FE_N+1)-1:0] infl_reg,
    input logic                      retire,
    input logic                      s_wq_valid,
    input logic                      s_wq_ready
);

  a_read_order :
  assert property (@(posedge clk) disable iff (rst) adm_go |-> !wq_m_valid)
  else $error("omr_resp_adm_chk: READ admitted while a responder write is queued");

  a_read_hold :
  assert property (@(posedge clk) disable iff (rst) rd_hold_reg && !m_ctx_req_ready |=> rd_hold_reg)
  else $error("omr_resp_adm_chk: held READ withdrawn");

  a_infl :
  assert property (@(posedge clk) disable iff (rst) 32'(infl_reg) <= FE_N)
  else $error("omr_resp_adm_chk: more packets in flight than forwarding entries");

  a_retire :
  assert property (@(posedge clk) disable iff (rst) retire |-> infl_reg != 0 || adm_go)
  else $error("omr_resp_adm_chk: retirement without a packet in flight");

  a_wq_room :
  assert property (@(posedge clk) disable iff (rst) s_wq_valid |-> s_wq_ready)
  else $error("omr_resp_adm_chk: context write pushed without room");

endmodule

bind omr_resp_adm omr_resp_adm_chk #(
    .FE_N(FE_N)
) u_omr_resp_adm_chk (
    .clk            (clk),
    .rst            (rst),
    .adm_go         (adm_go),
    .wq_m_valid     (wq_m_valid),
    .rd_hold_reg    (rd_hold_reg),
    .m_ctx_req_ready(m_ctx_req_ready),
    .infl_reg       (infl_reg),
    .retire         (retire),
    .s_wq_valid     (s_wq_valid),
    .s_wq_ready     (s_wq_ready)
);
