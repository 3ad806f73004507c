// omr_cq_in_chk: bound checker of omr_cq_in (CQE request merge and retirement hold).
// One port granted at a time; a request with SEQ_VALID leaves the hold stage only after its
// scatter has retired (serial compare against the pointer); the output holds until taken.
// Failing scatters, against the checker's own list of failures (queue, sequence number S):
// the first responder request of such a queue released with SEQ at or after S, or without
// SEQ, leaves with status OMR_ERR_AXI_SCATTER if it had none; every other request leaves with
// its own status. Once more than four failures were live at once (the design then replaces
// one), a request that would be marked may also leave unmarked.
`include "omr_defs.vh"

module omr_cq_in_chk (
    input logic                   clk,
    input logic                   rst,
    input logic [            2:0] grant,
    input logic                   fifo_m_ready,
    input logic [ `OMR_CQR_W-1:0] head,
    input logic                   head_resp,
    input logic [           15:0] retire_reg,
    input logic                   m_req_valid,
    input logic                   m_req_ready,
    input logic [ `OMR_CQR_W-1:0] m_req_desc,
    input logic                   s_fail_valid,
    input logic [`OMR_QIDF_W-1:0] s_fail_qid,
    input logic [ `OMR_SEQ_W-1:0] s_fail_seq
);

  localparam int NF = 4;

  typedef struct packed {
    logic [`OMR_QIDF_W-1:0] qid;
    logic [`OMR_SEQ_W-1:0]  seq;
  } fail_t;

  logic  [15:0] seq_dist;
  fail_t        fails      [$];
  logic         exp_v;
  logic  [ 7:0] exp_status;
  logic  [15:0] exp_qid;
  logic  [ 7:0] alt_status;
  logic         ovf;

  assign seq_dist = retire_reg - head[`OMR_CQR_SEQ+:16];

  // The released head's expected status; the newest failures are kept, as the design keeps
  // them. A failure written in the cycle of a release applies from the next release on.
  always_ff @(posedge clk) begin
    if (rst) begin
      fails.delete();
      exp_v <= 1'b0;
      ovf   <= 1'b0;
    end else begin
      if (fifo_m_ready) begin
        logic [7:0] st;
        logic       hit;
        st  = head[`OMR_CQR_STATUS+:8];
        hit = 1'b0;
        for (int i = fails.size() - 1; i >= 0; i--) begin
          logic [15:0] d;
          d = head[`OMR_CQR_SEQ+:16] - fails[i].seq;
          if (head_resp && head[`OMR_CQR_QID+:16] == fails[i].qid &&
              (!head[`OMR_CQR_SEQ_VALID] || !d[15])) begin
            hit = 1'b1;
            fails.delete(i);
          end
        end
        exp_v      <= 1'b1;
        exp_status <= (hit && st == `OMR_ERR_NONE) ? `OMR_ERR_AXI_SCATTER : st;
        alt_status <= (ovf || !hit) ? st : `OMR_ERR_AXI_SCATTER;
        exp_qid    <= head[`OMR_CQR_QID+:16];
      end else begin
        exp_v <= 1'b0;
      end
      if (s_fail_valid) begin
        fails.push_back('{qid: s_fail_qid, seq: s_fail_seq});
        if (fails.size() > NF) ovf <= 1'b1;
      end
    end
  end

  a_grant :
  assert property (@(posedge clk) disable iff (rst) $onehot0(grant))
  else $error("omr_cq_in_chk: arbiter grant not one-hot");

  a_retired :
  assert property (@(posedge clk) disable iff (rst)
      fifo_m_ready && head[`OMR_CQR_SEQ_VALID] |-> seq_dist != 16'd0 && !seq_dist[15])
  else $error("omr_cq_in_chk: CQE request released before its scatter retired");

  omr_stream_chk #(
      .W  ($bits(m_req_desc)),
      .MSG("omr_cq_in_chk: held request dropped or changed before taken")
  ) a_out_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_req_valid),
      .ready(m_req_ready),
      .data (m_req_desc)
  );

  a_fail_status :
  assert property (@(posedge clk) disable iff (rst)
      exp_v |-> m_req_valid && (m_req_desc[`OMR_CQR_STATUS+:8] == exp_status ||
                                m_req_desc[`OMR_CQR_STATUS+:8] == alt_status))
  else
    $error(
        "omr_cq_in_chk: CQE request of queue %0d released with status 0x%02h, expected 0x%02h",
        exp_qid,
        m_req_desc[`OMR_CQR_STATUS+:8],
        exp_status
    );

endmodule

bind omr_cq_in omr_cq_in_chk u_omr_cq_in_chk (
    .clk(clk),
    .rst(rst),
    .grant(grant),
    .fifo_m_ready(fifo_m_ready),
    .head({{(`OMR_CQR_W - `OMR_CQR_SEQ_VALID - 1) {1'b0}}, fifo_m_data[`OMR_CQR_SEQ_VALID:0]}),
    .head_resp(fifo_m_data[`OMR_CQR_SEQ_VALID+1]),
    .retire_reg(retire_reg),
    .m_req_valid(m_req_valid),
    .m_req_ready(m_req_ready),
    .m_req_desc(m_req_desc),
    .s_fail_valid(s_fail_valid),
    .s_fail_qid(s_fail_qid),
    .s_fail_seq(s_fail_seq)
);
