// omr_retx_adm_chk: bound checker of omr_retx_adm (admission and context port).
// Ordering: a READ of a queue with a context write of that queue still queued is admitted only
// while the queue's forwarding entry is valid, against the checker's own list of the queued
// writes' queues (pushed on s_wq, removed as each WRITE leaves on the port, in push order, its
// queue checked); a READ is held until taken. Arbitration: an expiry on offer waits behind at
// most EXP_WAIT descriptors. The response tag FIFO never refuses a tag; in-flight ACKs stay
// within FE_N; writes are pushed only with room; the ACK channel to the processing stage holds
// its payload. Head prefetch: a prefetch response comes exactly two cycles after its peek's
// transfer (no other), its tag FIFO never refuses a tag.
`include "omr_defs.vh"

module omr_retx_adm_chk #(
    parameter int FE_N     = 16,
    parameter int QID_W    = 15,
    parameter int EXP_WAIT = 3
) (
    input logic                      clk,
    input logic                      rst,
    input logic                      adm_go,
    input logic [         QID_W-1:0] h_qid,
    input logic                      lk_hit,
    input logic [         QID_W-1:0] s_wq_qid,
    input logic                      m_ctx_req_valid,
    input logic [         QID_W-1:0] m_ctx_req_qid,
    input logic                      m_ctx_req_wr,
    input logic                      s_ack_valid,
    input logic                      s_ack_ready,
    input logic                      s_tev_valid,
    input logic                      s_tev_ready,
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

  // The queues of the writes pushed and not yet issued, oldest first.
  logic        [QID_W-1:0] wq_model     [$];
  logic                    wq_model_hit;
  int unsigned             exp_waited;

  always_comb begin
    wq_model_hit = 1'b0;
    foreach (wq_model[i]) if (wq_model[i] == h_qid) wq_model_hit = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      wq_model.delete();
    end else begin
      if (m_ctx_req_valid && m_ctx_req_ready && m_ctx_req_wr) begin
        if (wq_model.size() == 0) begin
          $error("omr_retx_adm_chk: context WRITE issued with no write pushed");
        end else begin
          if (wq_model[0] != m_ctx_req_qid) begin
            $error("omr_retx_adm_chk: context WRITE of queue %0d issued, queue %0d pushed first",
                   m_ctx_req_qid, wq_model[0]);
          end
          void'(wq_model.pop_front());
        end
      end
      if (s_wq_push) wq_model.push_back(s_wq_qid);
    end
  end

  a_read_order :
  assert property (@(posedge clk) disable iff (rst) adm_go && wq_model_hit |-> lk_hit)
  else $error("omr_retx_adm_chk: READ admitted past a queued write of its queue, no entry");

  // Descriptors taken while one expiry is on offer and not taken.
  always_ff @(posedge clk) begin
    if (rst || !s_tev_valid || s_tev_ready) begin
      exp_waited <= 0;
    end else if (s_ack_valid && s_ack_ready) begin
      exp_waited <= exp_waited + 1;
    end
  end

  a_exp_wait :
  assert property (@(posedge clk) disable iff (rst)
      s_tev_valid && !s_tev_ready && s_ack_valid && s_ack_ready |-> exp_waited < EXP_WAIT)
  else $error("omr_retx_adm_chk: expiry waited behind more than %0d descriptors", EXP_WAIT);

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
    .FE_N    (FE_N),
    .QID_W   (QID_W),
    .EXP_WAIT(EXP_WAIT)
) u_omr_retx_adm_chk (
    .clk            (clk),
    .rst            (rst),
    .adm_go         (adm_go),
    .h_qid          (h_qid),
    .lk_hit         (lk_hit),
    .s_wq_qid       (s_wq_qid),
    .m_ctx_req_valid(m_ctx_req_valid),
    .m_ctx_req_qid  (m_ctx_req_qid),
    .m_ctx_req_wr   (m_ctx_req_op == `OMR_CTX_OP_WRITE),
    .s_ack_valid    (s_ack_valid),
    .s_ack_ready    (s_ack_ready),
    .s_tev_valid    (s_tev_valid),
    .s_tev_ready    (s_tev_ready),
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
