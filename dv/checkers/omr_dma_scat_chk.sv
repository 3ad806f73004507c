// omr_dma_scat_chk: bound checker of omr_dma_scat.
// Acceptance one-hot and only with queue space; RX buffer read requests held until taken;
// data returns only for outstanding reads; the payload and marker FIFOs have space for every
// push (the credit reserves it); the outstanding count stays within the credit; a frame is
// released from the zero-length path only with no read outstanding; each fragment is read as
// the number of beats that hold its bytes.
module omr_dma_scat_chk #(
    parameter int DATA_W      = 512,
    parameter int RXBUF_BYTES = 65536
) (
    input logic                                  clk,
    input logic                                  rst,
    input logic [                           1:0] acc_grant,
    input logic                                  space,
    input logic                                  rxv,
    input logic                                  rx_ready,
    input logic [$clog2(RXBUF_BYTES/256)+13-1:0] rx_payload,
    input logic                                  rx_data_valid,
    input logic [                           3:0] outst,
    input logic                                  mk_push,
    input logic                                  mk_ready,
    input logic                                  sd_ready,
    input logic                                  zfree,
    input logic                                  issue,
    input logic                                  act,
    input logic                                  start,
    input logic [                          12:0] h_len,
    input logic [                          12:0] h_off,
    input logic [                          15:0] h_beats
);

  localparam int KEEP_W = DATA_W / 8;

  a_acc :
  assert property (@(posedge clk) disable iff (rst) $onehot0(acc_grant) && ((|acc_grant) -> space))
  else $error("omr_dma_scat_chk: acceptance not one-hot or without queue space");

  omr_stream_chk #(
      .W  ($bits(rx_payload)),
      .MSG("omr_dma_scat_chk: RX buffer read dropped or changed before ready")
  ) a_rx_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(rxv),
      .ready(rx_ready),
      .data (rx_payload)
  );

  a_data_req :
  assert property (@(posedge clk) disable iff (rst) rx_data_valid |-> outst != 0)
  else $error("omr_dma_scat_chk: RX buffer data without an outstanding read");

  a_outst :
  assert property (@(posedge clk) disable iff (rst) outst <= 12)
  else $error("omr_dma_scat_chk: more reads outstanding than payload space");

  a_mk_space :
  assert property (@(posedge clk) disable iff (rst) mk_push |-> mk_ready)
  else $error("omr_dma_scat_chk: release marker FIFO overflow");

  a_sd_space :
  assert property (@(posedge clk) disable iff (rst) rx_data_valid |-> sd_ready)
  else $error("omr_dma_scat_chk: payload FIFO overflow");

  a_zfree :
  assert property (@(posedge clk) disable iff (rst) zfree |-> outst == 0 && !rx_data_valid && !act)
  else $error("omr_dma_scat_chk: zero-length release with reads outstanding");

  a_issue :
  assert property (@(posedge clk) disable iff (rst) issue |-> act)
  else $error("omr_dma_scat_chk: RX buffer read without an active fragment");

  a_beats :
  assert property (@(posedge clk) disable iff (rst) start |-> int'(h_beats) ==
      (int'(h_len) + int'(h_off) % KEEP_W + KEEP_W - 1) / KEEP_W)
  else
    $error(
        "omr_dma_scat_chk: fragment of %0d bytes at %0d read as %0d beats", h_len, h_off, h_beats
    );

endmodule

bind omr_dma_scat omr_dma_scat_chk #(
    .DATA_W     (DATA_W),
    .RXBUF_BYTES(RXBUF_BYTES)
) u_omr_dma_scat_chk (
    .clk          (clk),
    .rst          (rst),
    .acc_grant    (acc_grant),
    .space        (space),
    .rxv          (m_rxb_rd_valid),
    .rx_ready     (m_rxb_rd_ready),
    .rx_payload   ({m_rxb_rd_handle, m_rxb_rd_off}),
    .rx_data_valid(s_rxb_rd_valid),
    .outst        (4'(outst_reg)),
    .mk_push      (issue),
    .mk_ready     (mk_ready),
    .sd_ready     (sd_ready),
    .zfree        (zfree),
    .issue        (issue),
    .act          (act_reg),
    .start        (start),
    .h_len        (h_len),
    .h_off        (h_off),
    .h_beats      (16'(h_beats))
);
