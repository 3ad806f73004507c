// omr_desc_chk: bound checker of omr_desc (the descriptor cache's ports).
// Channel rules on requests, pushes, the DMA client and errors; one response per request;
// DMA reads of whole blocks that never cross 4 KB; register accesses answered at once.
module omr_desc_chk #(
    parameter int QID_W = 15
) (
    input logic             clk,
    input logic             rst,
    input logic             s_dreq_valid,
    input logic             s_dreq_ready,
    input logic [QID_W-1:0] s_dreq_qid,
    input logic [     15:0] s_dreq_idx,
    input logic [      7:0] s_dreq_tag,
    input logic             m_drsp_valid,
    input logic             s_rreq_valid,
    input logic             s_rreq_ready,
    input logic [QID_W-1:0] s_rreq_qid,
    input logic [     15:0] s_rreq_idx,
    input logic             m_rrsp_valid,
    input logic             s_push_valid,
    input logic             s_push_ready,
    input logic [QID_W-1:0] s_push_qid,
    input logic [     15:0] s_push_idx,
    input logic             m_dma_rd_valid,
    input logic             m_dma_rd_ready,
    input logic [     47:0] m_dma_rd_addr,
    input logic [     12:0] m_dma_rd_len,
    input logic             m_err_valid,
    input logic             m_err_ready,
    input logic [QID_W-1:0] m_err_qid,
    input logic             s_reg_valid,
    input logic             m_reg_ack
);

  int n_sq;
  int n_rq;

  always_ff @(posedge clk) begin
    if (rst) begin
      n_sq <= 0;
      n_rq <= 0;
    end else begin
      n_sq <= n_sq + int'(s_dreq_valid && s_dreq_ready) - int'(m_drsp_valid);
      n_rq <= n_rq + int'(s_rreq_valid && s_rreq_ready) - int'(m_rrsp_valid);
    end
  end

  omr_stream_chk #(
      .W  ($bits({s_dreq_qid, s_dreq_idx, s_dreq_tag})),
      .MSG("omr_desc_chk: SQ request dropped or changed before ready (requester side)")
  ) a_dreq_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(s_dreq_valid),
      .ready(s_dreq_ready),
      .data ({s_dreq_qid, s_dreq_idx, s_dreq_tag})
  );

  omr_stream_chk #(
      .W  ($bits({s_rreq_qid, s_rreq_idx})),
      .MSG("omr_desc_chk: RQ request dropped or changed before ready (requester side)")
  ) a_rreq_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(s_rreq_valid),
      .ready(s_rreq_ready),
      .data ({s_rreq_qid, s_rreq_idx})
  );

  omr_stream_chk #(
      .W  ($bits({s_push_qid, s_push_idx})),
      .MSG("omr_desc_chk: push dropped or changed before ready (register block side)")
  ) a_push_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(s_push_valid),
      .ready(s_push_ready),
      .data ({s_push_qid, s_push_idx})
  );

  omr_stream_chk #(
      .W  ($bits({m_dma_rd_addr, m_dma_rd_len})),
      .MSG("omr_desc_chk: DMA read dropped or changed before ready")
  ) a_dma_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_dma_rd_valid),
      .ready(m_dma_rd_ready),
      .data ({m_dma_rd_addr, m_dma_rd_len})
  );

  omr_stream_chk #(
      .W  ($bits(m_err_qid)),
      .MSG("omr_desc_chk: error report dropped or changed before ready")
  ) a_err_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_err_valid),
      .ready(m_err_ready),
      .data (m_err_qid)
  );

  a_rsp_count :
  assert property (@(posedge clk) disable iff (rst) n_sq >= 0 && n_rq >= 0)
  else $error("omr_desc_chk: more responses than requests");

  a_dma_shape :
  assert property (@(posedge clk) disable iff (rst)
      m_dma_rd_valid |-> m_dma_rd_len != 0 && m_dma_rd_len[5:0] == 0 && m_dma_rd_addr[5:0] == 0 &&
      m_dma_rd_len <= 1024 &&
      (m_dma_rd_addr[47:12] == 36'((m_dma_rd_addr + 48'(m_dma_rd_len) - 1) >> 12)))
  else
    $error(
        "omr_desc_chk: DMA read %h+%0d not whole blocks within 4 KB", m_dma_rd_addr, m_dma_rd_len
    );

  a_reg_ack :
  assert property (@(posedge clk) disable iff (rst) s_reg_valid |=> m_reg_ack)
  else $error("omr_desc_chk: register access not answered");

endmodule

bind omr_desc omr_desc_chk #(
    .QID_W(QID_W)
) u_omr_desc_chk (
    .clk           (clk),
    .rst           (rst),
    .s_dreq_valid  (s_dreq_valid),
    .s_dreq_ready  (s_dreq_ready),
    .s_dreq_qid    (s_dreq_qid),
    .s_dreq_idx    (s_dreq_idx),
    .s_dreq_tag    (s_dreq_tag),
    .m_drsp_valid  (m_drsp_valid),
    .s_rreq_valid  (s_rreq_valid),
    .s_rreq_ready  (s_rreq_ready),
    .s_rreq_qid    (s_rreq_qid),
    .s_rreq_idx    (s_rreq_idx),
    .m_rrsp_valid  (m_rrsp_valid),
    .s_push_valid  (s_push_valid),
    .s_push_ready  (s_push_ready),
    .s_push_qid    (s_push_qid),
    .s_push_idx    (s_push_idx),
    .m_dma_rd_valid(m_dma_rd_valid),
    .m_dma_rd_ready(m_dma_rd_ready),
    .m_dma_rd_addr (m_dma_rd_addr),
    .m_dma_rd_len  (m_dma_rd_len),
    .m_err_valid   (m_err_valid),
    .m_err_ready   (m_err_ready),
    .m_err_qid     (m_err_qid),
    .s_reg_valid   (s_reg_valid),
    .m_reg_ack     (m_reg_ack)
);
