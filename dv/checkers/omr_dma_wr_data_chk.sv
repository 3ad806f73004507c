// omr_dma_wr_data_chk: bound checker of omr_dma_wr_data.
// The clients' last flags agree with the request lengths (a source beat with last is the
// request's final source beat and the reverse); source beats are taken only for the head
// request's client; every merged W beat finds space in the W FIFO; W held until accepted;
// every W beat has at least one strobe; wvalid only with a burst entry (its AW presented);
// every burst queue push finds space.
module omr_dma_wr_data_chk #(
    parameter int DATA_W = 512
) (
    input logic                clk,
    input logic                rst,
    input logic                ctx_hs,
    input logic                ctx_last,
    input logic                cpl_hs,
    input logic                cpl_last,
    input logic                sdat_hs,
    input logic                rend,
    input logic [         1:0] h_src,
    input logic                mg_valid,
    input logic                wf_ready,
    input logic                wvalid,
    input logic                wready,
    input logic                bq_valid,
    input logic                bb_valid,
    input logic                bq_space,
    input logic [  DATA_W-1:0] wdata,
    input logic [DATA_W/8-1:0] wstrb,
    input logic                wlast
);

  a_ctx_last :
  assert property (@(posedge clk) disable iff (rst) ctx_hs |-> h_src == 2'd0 && ctx_last == rend)
  else $error("omr_dma_wr_data_chk: context write data last does not match the length");

  a_cpl_last :
  assert property (@(posedge clk) disable iff (rst) cpl_hs |-> h_src == 2'd1 && cpl_last == rend)
  else $error("omr_dma_wr_data_chk: completion write data last does not match the length");

  a_sdat :
  assert property (@(posedge clk) disable iff (rst) sdat_hs |-> h_src == 2'd2)
  else $error("omr_dma_wr_data_chk: scatter payload taken for another client");

  a_one_src :
  assert property (@(posedge clk) disable iff (rst) $onehot0({ctx_hs, cpl_hs, sdat_hs}))
  else $error("omr_dma_wr_data_chk: two source beats taken in one cycle");

  a_wf :
  assert property (@(posedge clk) disable iff (rst) mg_valid |-> wf_ready)
  else $error("omr_dma_wr_data_chk: W FIFO overflow");

  omr_stream_chk #(
      .W  ($bits({wdata, wstrb, wlast})),
      .MSG("omr_dma_wr_data_chk: W dropped or changed before wready")
  ) a_w_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(wvalid),
      .ready(wready),
      .data ({wdata, wstrb, wlast})
  );

  a_bq :
  assert property (@(posedge clk) disable iff (rst) bb_valid |-> bq_space)
  else $error("omr_dma_wr_data_chk: burst queue overflow");

  a_strb :
  assert property (@(posedge clk) disable iff (rst) wvalid |-> wstrb != '0 && bq_valid)
  else $error("omr_dma_wr_data_chk: W beat without strobes or without its burst");

endmodule

bind omr_dma_wr_data omr_dma_wr_data_chk #(
    .DATA_W(DATA_W)
) u_omr_dma_wr_data_chk (
    .clk     (clk),
    .rst     (rst),
    .ctx_hs  (s_ctx_wrd_valid && s_ctx_wrd_ready),
    .ctx_last(s_ctx_wrd_last),
    .cpl_hs  (s_cpl_wrd_valid && s_cpl_wrd_ready),
    .cpl_last(s_cpl_wrd_last),
    .sdat_hs (s_sdat_valid && s_sdat_ready),
    .rend    (rend),
    .h_src   (h_src),
    .mg_valid(mg_valid),
    .wf_ready(wf_ready),
    .wvalid  (m_axi_wvalid),
    .wready  (m_axi_wready),
    .bq_valid(bq_valid),
    .bb_valid(bb_valid),
    .bq_space(bq_space),
    .wdata   (m_axi_wdata),
    .wstrb   (m_axi_wstrb),
    .wlast   (m_axi_wlast)
);
