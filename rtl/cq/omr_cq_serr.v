// omr_cq_serr: scatter error intake of the completion unit. Takes every scatter write error
//   report (queue; OMR_ERR_AXI_SCATTER from the responder) at once, without waiting for the
//   error controller, and in the cycle it is taken:
//   - acknowledges it to the DMA engine (m_ack), whose retirement pointer is held at the
//     failing scatter's sequence number until then, so no CQE after it has been released;
//   - gives (queue, that sequence number) to the input stage's failure table (m_fail), which
//     turns the queue's next responder CQE at or after it into an error CQE;
//   - queues the report for the error controller (m_err), which moves the queue to ERROR. A
//     queue already waiting in that four-entry queue is not queued twice.
// Ordering: reports arrive in the order the DMA engine retired the failing scatters, the
//   order of its held sequence numbers, so scat_retire at the take is the report's own.
// Latency: a report is taken in the cycle it is offered while the queue has room or holds its
//   queue; m_err is valid one cycle after the take.
// Handshakes: s_rpt valid/ready; m_err valid/ready; m_ack and m_fail are pulses.
`include "omr_defs.vh"

module omr_cq_serr #(
    parameter integer QID_W = 15
) (
    input  wire                  clk,           // clock
    input  wire                  rst,           // synchronous reset, active high
    // scatter error reports
    input  wire                  s_rpt_valid,   // report offered
    output wire                  s_rpt_ready,   // taken
    input  wire [     QID_W-1:0] s_rpt_qid,     // queue
    // DMA engine retirement pointer and acknowledge
    input  wire [`OMR_SEQ_W-1:0] scat_retire,   // held at the oldest failing scatter
    output wire                  m_ack,         // that scatter's error is known (pulse)
    // failure table entry for the input stage
    output wire                  m_fail_valid,  // entry written (pulse)
    output wire [     QID_W-1:0] m_fail_qid,    // queue
    output wire [`OMR_SEQ_W-1:0] m_fail_seq,    // sequence number of the failing scatter
    // reports for the error controller
    output wire                  m_err_valid,   // report offered
    input  wire                  m_err_ready,   // taken
    output wire [     QID_W-1:0] m_err_qid,     // queue
    // events
    output wire                  ev_merged      // report for a queue already queued
);

  localparam integer PD = 4;
  localparam integer PW = $clog2(PD);

  reg  [QID_W-1:0] pq_qid_reg       [0:PD-1];
  reg  [   PD-1:0] pq_v_reg;
  reg  [   PW-1:0] pq_wr_reg;
  reg  [   PW-1:0] pq_rd_reg;
  wire [   PD-1:0] pq_hit;
  wire             hit = |pq_hit;
  wire             full = &pq_v_reg;
  wire             take;
  wire             push;
  wire             pop;

  genvar i;
  generate
    for (i = 0; i < PD; i = i + 1) begin : g_hit
      assign pq_hit[i] = pq_v_reg[i] && (pq_qid_reg[i] == s_rpt_qid);
    end
  endgenerate

  assign s_rpt_ready = hit || !full;
  assign take        = s_rpt_valid && s_rpt_ready;
  assign push        = take && !hit;
  assign pop         = m_err_valid && m_err_ready;

  // ------------------------------------------------------------------------------------------
  // Report queue for the error controller (in order; entries valid from read to write pointer)
  // ------------------------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      pq_v_reg  <= {PD{1'b0}};
      pq_wr_reg <= {PW{1'b0}};
      pq_rd_reg <= {PW{1'b0}};
    end else begin
      if (push) begin
        pq_wr_reg <= pq_wr_reg + 1'b1;
      end
      if (pop) begin
        pq_rd_reg <= pq_rd_reg + 1'b1;
      end
      pq_v_reg <= (pq_v_reg | (push ? ({{(PD - 1) {1'b0}}, 1'b1} << pq_wr_reg) : {PD{1'b0}})) &
          ~(pop ? ({{(PD - 1) {1'b0}}, 1'b1} << pq_rd_reg) : {PD{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (push) begin
      pq_qid_reg[pq_wr_reg] <= s_rpt_qid;
    end
  end

  assign m_err_valid  = pq_v_reg[pq_rd_reg];
  assign m_err_qid    = pq_qid_reg[pq_rd_reg];

  assign m_ack        = take;
  assign m_fail_valid = take;
  assign m_fail_qid   = s_rpt_qid;
  assign m_fail_seq   = scat_retire;
  assign ev_merged    = take && hit;

endmodule
