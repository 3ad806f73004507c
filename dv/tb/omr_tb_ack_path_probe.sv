// omr_tb_ack_path_probe: records into omr_ack_path_data the cycles of one instance's ACK-path
// events (connected by hierarchical reference in omr_tb_top): ACK descriptors taken and held
// on s_ack of omr_retx, retransmit-entry expiries taken on its wheel's m_exp, arm events
// admitted, its events 0 and 14, the RX parser's event 4, the context cache's events 0, 1, 2,
// 5 and 9, its refusals of requester retransmission's requests and the segmenter's requests
// it took. It reads only; no RTL change.
module omr_tb_ack_path_probe #(
    parameter int QP_W = 14
) (
    input logic                             clk,
    input longint unsigned                  cycle,
    input logic                             rst,
    input logic                             ack_valid,
    input logic                             ack_ready,
    input logic            [`OMR_RPD_W-1:0] ack_desc,
    input logic                             exp_valid,
    input logic                             exp_ready,
    input logic            [        QP_W:0] exp_ent,
    input logic                             arm_valid,
    input logic                             arm_ready,
    input logic            [ `OMR_EV_W-1:0] ev_retx,
    input logic            [ `OMR_EV_W-1:0] ev_rxp,
    input logic            [ `OMR_EV_W-1:0] ev_ctx,
    input logic                             ctx_retx_valid,
    input logic                             ctx_retx_ready,
    input logic                             ctx_seg_valid,
    input logic                             ctx_seg_ready
);
  logic ack_is_ack;
  assign ack_is_ack = ack_desc[`OMR_RPD_TH+8*`OMR_TH_OPCODE+:8] == `OMR_OPC_ACK;

  always @(posedge clk) begin
    if (!rst) begin
      if (ack_valid && ack_is_ack && ack_ready)
        omr_dv_pkg::omr_ack_path_data::ack_take.push_back(cycle);
      if (ack_valid && ack_is_ack && !ack_ready)
        omr_dv_pkg::omr_ack_path_data::ack_wait.push_back(cycle);
      if (exp_valid && exp_ready && !exp_ent[QP_W])
        omr_dv_pkg::omr_ack_path_data::exp_take.push_back(cycle);
      if (arm_valid && arm_ready) omr_dv_pkg::omr_ack_path_data::arm_take.push_back(cycle);
      if (ev_retx[0]) omr_dv_pkg::omr_ack_path_data::ack_done.push_back(cycle);
      if (ev_retx[14]) omr_dv_pkg::omr_ack_path_data::timeout.push_back(cycle);
      if (ev_rxp[4]) omr_dv_pkg::omr_ack_path_data::rx_drop.push_back(cycle);
      if (ev_ctx[0]) omr_dv_pkg::omr_ack_path_data::ctx_hit.push_back(cycle);
      if (ev_ctx[1]) omr_dv_pkg::omr_ack_path_data::ctx_miss.push_back(cycle);
      if (ev_ctx[2]) omr_dv_pkg::omr_ack_path_data::ctx_merge.push_back(cycle);
      if (ev_ctx[5]) omr_dv_pkg::omr_ack_path_data::ctx_set_wait.push_back(cycle);
      if (ev_ctx[9]) omr_dv_pkg::omr_ack_path_data::ctx_park.push_back(cycle);
      if (ctx_retx_valid && !ctx_retx_ready)
        omr_dv_pkg::omr_ack_path_data::ctx_retx_refused.push_back(cycle);
      if (ctx_seg_valid && ctx_seg_ready)
        omr_dv_pkg::omr_ack_path_data::ctx_seg_take.push_back(cycle);
    end
  end
endmodule
