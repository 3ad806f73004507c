// omr_desc_fill_chk: bound checker of omr_desc_fill (the descriptor refill engine).
// Every read returns chunk * (512 / DATA_W) beats with last on the final one, beats are taken
// only with a read in flight, a landing block is never overwritten before its array released
// it, and the error register is loaded only when free.
module omr_desc_fill_chk #(
    parameter int DATA_W = 512
) (
    input logic       clk,
    input logic       rst,
    input logic       beat,
    input logic       trk_v,
    input logic       s_dma_rd_last,
    input logic [4:0] t_n,
    input logic       land_v_reg,
    input logic       land_pop,
    input logic       need_err,
    input logic       m_err_valid,
    input logic       m_err_ready,
    input logic       m_dma_rd_valid,
    input logic       m_dma_rd_ready
);

  localparam int BPB = 512 / DATA_W;

  int beats;

  always_ff @(posedge clk) begin
    if (rst) begin
      beats <= 0;
    end else if (beat) begin
      beats <= s_dma_rd_last ? 0 : beats + 1;
    end
  end

  a_beat_read :
  assert property (@(posedge clk) disable iff (rst) beat |-> trk_v)
  else $error("omr_desc_fill_chk: beat without a read in flight");

  a_last :
  assert property (@(posedge clk) disable iff (rst)
      beat |-> s_dma_rd_last == (beats + 1 == 32'(t_n) * BPB))
  else $error("omr_desc_fill_chk: read of %0d blocks ended at beat %0d", t_n, beats + 1);

  a_land_hold :
  assert property (@(posedge clk) disable iff (rst) beat |-> !land_v_reg)
  else $error("omr_desc_fill_chk: beat taken over an unreleased block");

  a_land_pop :
  assert property (@(posedge clk) disable iff (rst) land_pop |-> land_v_reg)
  else $error("omr_desc_fill_chk: release without a block");

  a_err_free :
  assert property (@(posedge clk) disable iff (rst)
      beat && need_err |-> !m_err_valid || m_err_ready)
  else $error("omr_desc_fill_chk: error report overwritten");

  a_rd_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_dma_rd_valid && !m_dma_rd_ready |=> m_dma_rd_valid)
  else $error("omr_desc_fill_chk: DMA read withdrawn");

endmodule

bind omr_desc_fill omr_desc_fill_chk #(
    .DATA_W(DATA_W)
) u_omr_desc_fill_chk (
    .clk           (clk),
    .rst           (rst),
    .beat          (beat),
    .trk_v         (trk_v),
    .s_dma_rd_last (s_dma_rd_last),
    .t_n           (t_n),
    .land_v_reg    (land_v_reg),
    .land_pop      (land_pop),
    .need_err      (need_err),
    .m_err_valid   (m_err_valid),
    .m_err_ready   (m_err_ready),
    .m_dma_rd_valid(m_dma_rd_valid),
    .m_dma_rd_ready(m_dma_rd_ready)
);
