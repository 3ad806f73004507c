// omr_retx_adm_chk: bound checker of omr_retx_adm (admission and context port).
// A READ is admitted only while no context write is queued and is held until taken; the
// response tag FIFO never refuses a tag; in-flight ACKs stay within FE_N; writes are pushed
// only with room; the ACK channel to the processing stage holds its payload. Head prefetch:
// a prefetch response comes exactly two cycles after its peek's transfer (no other), its tag
// FIFO never refuses a tag.
module omr_retx_adm_chk #(
    parameter int FE_N = 16
) (
    input logic                      clk,
    input logic                      rst,
    input logic                      adm_go,
    input logic                      wq_m_valid,
    input logic                      rd_hold_reg,
    input logic                      m_ctx_req_ready,
    input logic                      rsp_rd,
    input logic                      tq_s_ready,
    input logic [$clog2(FE_N+1)-1:0] infl_reg,
    input logic                      s_wq_push,
    input logic                      s_wq_ready,
    input logic                      m_ak_valid,
    input logic                      m_ak_ready,
    input logic [              23:0] m_ak_psn,
    input logic                      s_pf_valid,
    input logic                      pf_sh2_v_reg,
    input logic                      pfq_s_ready
);

  a_read_order :
  assert property (@(posedge clk) disable iff (rst) adm_go |-> !wq_m_valid)
  else $error("omr_retx_adm_chk: READ admitted while a context write is queued");

  a_read_hold :
  assert property (@(posedge clk) disable iff (rst) rd_hold_reg && !m_ctx_req_ready |=> rd_hold_reg)
  else $error("omr_retx_adm_chk: held READ withdrawn");

  a_tag_room :
  assert property (@(posedge clk) disable iff (rst) rsp_rd |-> tq_s_ready)
  else $error("omr_retx_adm_chk: context response tag lost");

  a_infl :
  assert property (@(posedge clk) disable iff (rst) 32'(infl_reg) <= FE_N)
  else $error("omr_retx_adm_chk: more ACKs in flight than forwarding entries");

  a_wq_room :
  assert property (@(posedge clk) disable iff (rst) s_wq_push |-> s_wq_ready)
  else $error("omr_retx_adm_chk: context write pushed without room");

  omr_stream_chk #(
      .W  ($bits(m_ak_psn)),
      .MSG("omr_retx_adm_chk: ACK to processing dropped or changed before taken")
  ) a_ak_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_ak_valid),
      .ready(m_ak_ready),
      .data (m_ak_psn)
  );


  a_pf_rsp :
  assert property (@(posedge clk) disable iff (rst) s_pf_valid == pf_sh2_v_reg)
  else $error("omr_retx_adm_chk: prefetch response not two cycles after its peek");

  a_pf_room :
  assert property (@(posedge clk) disable iff (rst) adm_go |-> pfq_s_ready)
  else $error("omr_retx_adm_chk: prefetch request lost");
endmodule

bind omr_retx_adm omr_retx_adm_chk #(
    .FE_N(FE_N)
) u_omr_retx_adm_chk (
    .clk            (clk),
    .rst            (rst),
    .adm_go         (adm_go),
    .wq_m_valid     (wq_m_valid),
    .rd_hold_reg    (rd_hold_reg),
    .m_ctx_req_ready(m_ctx_req_ready),
    .rsp_rd         (rsp_rd),
    .tq_s_ready     (u_tagq.s_ready),
    .infl_reg       (infl_reg),
    .s_wq_push      (s_wq_push),
    .s_wq_ready     (s_wq_ready),
    .m_ak_valid     (m_ak_valid),
    .m_ak_ready     (m_ak_ready),
    .m_ak_psn       (m_ak_psn),
    .s_pf_valid     (s_pf_valid),
    .pf_sh2_v_reg   (pf_sh2_v_reg),
    .pfq_s_ready    (u_pfq.s_ready)
);
