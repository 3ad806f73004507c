// omr_retx_arm_chk: bound checker of omr_retx_arm (arm events of the retransmit timer).
// No arm is ever dropped, checked end to end against the checker's own record of the queues
// owed an event: a record taken makes its queue owed one, and an event of that queue taken at
// the output in the same or a later cycle pays it; whenever the unit is idle (FIFO empty,
// pending set empty, no drain in flight, no offer) no queue is owed one. Every drain of the
// pending set emits a queue whose bit was set and not yet drained. The drain FIFO never
// overflows; the output holds its offer until taken.
module omr_retx_arm_chk #(
    parameter int NUM_QP = 16384,
    parameter int QP_W   = 14,
    parameter int NW     = 256
) (
    input logic            clk,
    input logic            rst,
    input logic            s_rec_valid,
    input logic [QP_W-1:0] s_rec_qid,
    input logic            ps_set,
    input logic            fq_m_valid,
    input logic [  NW-1:0] sum_reg,
    input logic            w_v_reg,
    input logic            w_emit,
    input logic [QP_W-1:0] w_qid,
    input logic            dq_s_ready,
    input logic [     1:0] dq_count,
    input logic            m_valid,
    input logic            m_ready,
    input logic [QP_W-1:0] m_qid,
    input logic [    23:0] m_psn,
    input logic            m_nopsn
);

  a_dq_room :
  assert property (@(posedge clk) disable iff (rst) w_emit |-> dq_s_ready)
  else $error("omr_retx_arm_chk: a pending-set drain found its output FIFO full");

  omr_stream_chk #(
      .W  ($bits({m_qid, m_psn, m_nopsn})),
      .MSG("omr_retx_arm_chk: an arm event offered was withdrawn or changed")
  ) a_m_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_valid),
      .ready(m_ready),
      .data ({m_qid, m_psn, m_nopsn})
  );

  // owed[q]: a record of q was taken and no event of q has left since; pend[q]: q's bit was
  // set in the pending set and not yet drained.
  bit          owed   [NUM_QP];
  bit          pend   [NUM_QP];
  int unsigned n_owed;
  logic        idle;
  assign idle = !fq_m_valid && (sum_reg == '0) && !w_v_reg && (dq_count == 2'd0) && !m_valid &&
      !s_rec_valid;

  always @(posedge clk) begin
    if (rst) begin
      foreach (owed[i]) owed[i] = 1'b0;
      foreach (pend[i]) pend[i] = 1'b0;
      n_owed = 0;
    end else begin
      if (s_rec_valid && !owed[s_rec_qid]) begin
        owed[s_rec_qid] = 1'b1;
        n_owed++;
      end
      if (m_valid && m_ready) begin
        if (owed[m_qid]) n_owed--;
        owed[m_qid] = 1'b0;
      end
      // A drain in stage W clears the bit it emits; a set issued in the same cycle is applied
      // after it (its stage W follows).
      if (w_emit) begin
        a_emit_pending :
        assert (pend[w_qid])
        else $error("omr_retx_arm_chk: pending-set drain of queue %0d, which was not set", w_qid);
        pend[w_qid] = 1'b0;
      end
      if (ps_set) pend[s_rec_qid] = 1'b1;
    end
  end

  a_no_lost_arm :
  assert property (@(posedge clk) disable iff (rst) idle |-> n_owed == 0)
  else
    $error("omr_retx_arm_chk: idle while %0d queues with records taken got no arm event", n_owed);

endmodule

bind omr_retx_arm omr_retx_arm_chk #(
    .NUM_QP(NUM_QP),
    .QP_W  (QP_W),
    .NW    (NW)
) u_omr_retx_arm_chk (
    .clk        (clk),
    .rst        (rst),
    .s_rec_valid(s_rec_valid),
    .s_rec_qid  (s_rec_qid),
    .ps_set     (ps_set),
    .fq_m_valid (fq_m_valid),
    .sum_reg    (sum_reg),
    .w_v_reg    (w_v_reg),
    .w_emit     (w_emit),
    .w_qid      ({w_word_reg, w_low_idx}),
    .dq_s_ready (dq_s_ready),
    .dq_count   (dq_count),
    .m_valid    (m_valid),
    .m_ready    (m_ready),
    .m_qid      (m_qid),
    .m_psn      (m_psn),
    .m_nopsn    (m_nopsn)
);
