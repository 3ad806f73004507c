// omr_ctx_fill_chk: bound checker of omr_ctx_fill (fill path and drain control).
// Read beats arrive only with a fill in flight, carry the set of the oldest fill as tag and
// have last exactly on beat ceil(128/KEEP_W); the fill and miss FIFOs and the drain FIFO never
// overflow; a dequeue result only for a dequeue in flight, whose count stays within the drain
// FIFO; a drain starts only on an assembled line and ends only while active.
module omr_ctx_fill_chk #(
    parameter int SET_W  = 7,
    parameter int QID_W  = 15,
    parameter int WAY_W  = 2,
    parameter int DATA_W = 512,
    parameter int DF_D   = 6
) (
    input logic                      clk,
    input logic                      rst,
    input logic                      beat_go,
    input logic                      beat_last,
    input logic                      s_dma_rd_last,
    input logic [               7:0] s_dma_rd_tag,
    input logic                      ff_m_valid,
    input logic [     QID_W+WAY_W:0] ff_m_data,      // {broken, way, qid}
    input logic                      rd_go,
    input logic                      ff_s_ready,
    input logic                      mf_push,
    input logic                      mf_s_ready,
    input logic                      m_deq_valid,
    input logic                      m_deq_empty,
    input logic                      df_s_ready,
    input logic [$clog2(DF_D+1)-1:0] infl_reg,
    input logic                      drn_start,
    input logic                      asm_full_reg,
    input logic                      term,
    input logic                      act_reg
);

  logic [SET_W+7:0] head_tag;
  assign head_tag = {8'd0, ff_m_data[SET_W-1:0]};

  a_beat_fill :
  assert property (@(posedge clk) disable iff (rst) beat_go |-> ff_m_valid)
  else $error("omr_ctx_fill_chk: read data with no fill in flight");

  a_beat_last :
  assert property (@(posedge clk) disable iff (rst) beat_go |-> s_dma_rd_last == beat_last)
  else $error("omr_ctx_fill_chk: last flag not on beat %0d of the line", 1024 / DATA_W);

  a_beat_tag :
  assert property (@(posedge clk) disable iff (rst) beat_go |-> s_dma_rd_tag == head_tag[7:0])
  else $error("omr_ctx_fill_chk: read data tag %0d is not the oldest fill's set", s_dma_rd_tag);

  a_ff_space :
  assert property (@(posedge clk) disable iff (rst) rd_go |-> ff_s_ready)
  else $error("omr_ctx_fill_chk: fill FIFO overflow");

  a_mf_space :
  assert property (@(posedge clk) disable iff (rst) mf_push |-> mf_s_ready)
  else $error("omr_ctx_fill_chk: miss FIFO overflow");

  a_deq_inflight :
  assert property (@(posedge clk) disable iff (rst) m_deq_valid |-> infl_reg != 0)
  else $error("omr_ctx_fill_chk: dequeue result without a dequeue in flight");

  a_df_space :
  assert property (@(posedge clk) disable iff (rst) m_deq_valid && !m_deq_empty |-> df_s_ready)
  else $error("omr_ctx_fill_chk: drain FIFO overflow");

  a_infl_max :
  assert property (@(posedge clk) disable iff (rst) 32'(infl_reg) <= DF_D)
  else $error("omr_ctx_fill_chk: %0d dequeues in flight", infl_reg);

  a_start :
  assert property (@(posedge clk) disable iff (rst) drn_start |-> asm_full_reg)
  else $error("omr_ctx_fill_chk: drain started without an assembled line");

  a_term :
  assert property (@(posedge clk) disable iff (rst) term |-> act_reg)
  else $error("omr_ctx_fill_chk: drain ended while idle");

endmodule

bind omr_ctx_fill omr_ctx_fill_chk #(
    .SET_W (SET_W),
    .QID_W (QID_W),
    .WAY_W (WAY_W),
    .DATA_W(DATA_W),
    .DF_D  (DF_D)
) u_omr_ctx_fill_chk (
    .clk          (clk),
    .rst          (rst),
    .beat_go      (beat_go),
    .beat_last    (beat_last),
    .s_dma_rd_last(s_dma_rd_last),
    .s_dma_rd_tag (s_dma_rd_tag),
    .ff_m_valid   (ff_m_valid),
    .ff_m_data    (ff_m_data),
    .rd_go        (rd_go),
    .ff_s_ready   (ff_s_ready),
    .mf_push      (mf_push),
    .mf_s_ready   (mf_s_ready),
    .m_deq_valid  (m_deq_valid),
    .m_deq_empty  (m_deq_empty),
    .df_s_ready   (df_s_ready),
    .infl_reg     (infl_reg),
    .drn_start    (drn_start),
    .asm_full_reg (asm_full_reg),
    .term         (term),
    .act_reg      (act_reg)
);
