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

  // Four entries; a report waits (s_rpt_ready low) while they hold four other queues.
  localparam integer PD = 4;

  wire hit;
  wire full;
  wire take;

  assign s_rpt_ready = hit || !full;
  assign take        = s_rpt_valid && s_rpt_ready;

  // Report queue for the error controller, in order; a queue already queued is merged.
  omr_key_fifo #(
      .KEY_W(QID_W),
      .DEPTH(PD)
  ) u_q (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_rpt_valid),
      .s_key  (s_rpt_qid),
      .s_hit  (hit),
      .s_full (full),
      .m_valid(m_err_valid),
      .m_ready(m_err_ready),
      .m_key  (m_err_qid)
  );

  assign m_ack        = take;
  assign m_fail_valid = take;
  assign m_fail_qid   = s_rpt_qid;
  assign m_fail_seq   = scat_retire;
  assign ev_merged    = take && hit;

endmodule
