// omr_tb_wake_probe: records into omr_wake_probe_data, for the queues a test watches, one
// instance's context requests of the segmenter and of requester retransmission taken by the
// context cache, the kicks the scheduler takes from requester retransmission, the dispatches
// the segmenter takes and the reports the scheduler takes (connected by hierarchical
// reference in omr_tb_top). It reads only; no RTL change.
module omr_tb_wake_probe #(
    parameter int QID_W = 15
) (
    input logic                                clk,
    input longint unsigned                     cycle,
    input logic                                rst,
    input logic                                seg_valid,
    input logic                                seg_ready,
    input logic            [        QID_W-1:0] seg_qid,
    input logic            [`OMR_CTX_OP_W-1:0] seg_op,
    input logic                                retx_valid,
    input logic                                retx_ready,
    input logic            [        QID_W-1:0] retx_qid,
    input logic            [`OMR_CTX_OP_W-1:0] retx_op,
    input logic                                kick_valid,
    input logic                                kick_ready,
    input logic            [        QID_W-1:0] kick_qid,
    input logic                                dsp_valid,
    input logic                                dsp_ready,
    input logic            [        QID_W-1:0] dsp_qid,
    input logic                                rpt_valid,
    input logic                                rpt_ready,
    input logic            [        QID_W-1:0] rpt_qid,
    input logic            [   `OMR_RPT_W-1:0] rpt_reason
);
  import omr_dv_pkg::omr_wake_probe_data;

  always @(posedge clk) begin
    if (!rst) begin
      if (seg_valid && seg_ready && omr_wake_probe_data::is_watched(32'(seg_qid)))
        omr_wake_probe_data::record(cycle,
                                    (seg_op == `OMR_CTX_OP_WRITE) ?
                                    omr_wake_probe_data::SEG_WRITE :
                                    omr_wake_probe_data::SEG_READ,
                                    32'(seg_qid), 0);
      if (retx_valid && retx_ready && omr_wake_probe_data::is_watched(32'(retx_qid)))
        omr_wake_probe_data::record(cycle,
                                    (retx_op == `OMR_CTX_OP_WRITE) ?
                                    omr_wake_probe_data::RETX_WRITE :
                                    omr_wake_probe_data::RETX_READ,
                                    32'(retx_qid), 0);
      if (kick_valid && kick_ready && omr_wake_probe_data::is_watched(32'(kick_qid)))
        omr_wake_probe_data::record(cycle, omr_wake_probe_data::KICK, 32'(kick_qid), 0);
      if (dsp_valid && dsp_ready && omr_wake_probe_data::is_watched(32'(dsp_qid)))
        omr_wake_probe_data::record(cycle, omr_wake_probe_data::DISPATCH, 32'(dsp_qid), 0);
      if (rpt_valid && rpt_ready && omr_wake_probe_data::is_watched(32'(rpt_qid)))
        omr_wake_probe_data::record(cycle, omr_wake_probe_data::REPORT, 32'(rpt_qid),
                                    32'(rpt_reason));
    end
  end
endmodule
