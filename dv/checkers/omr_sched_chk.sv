// omr_sched_chk: bound checker of omr_sched (the doorbell scheduler's ports).
// Channel rules, no queue dispatched while it is in service, reports only for queues in
// service, at most OMR_SCHED_AHEAD services outstanding, register accesses answered.
module omr_sched_chk #(
    parameter int QID_W = 15
) (
    input logic             clk,
    input logic             rst,
    input logic             s_sqdb_valid,
    input logic             s_sqdb_ready,
    input logic [QID_W-1:0] s_sqdb_qid,
    input logic [     15:0] s_sqdb_pi,
    input logic             m_dsp_valid,
    input logic             m_dsp_ready,
    input logic [QID_W-1:0] m_dsp_qid,
    input logic [     15:0] m_dsp_pi,
    input logic [      7:0] m_dsp_burst,
    input logic [      1:0] m_dsp_cls,
    input logic             s_rpt_valid,
    input logic             s_rpt_ready,
    input logic [QID_W-1:0] s_rpt_qid,
    input logic             s_kick_valid,
    input logic             s_kick_ready,
    input logic [QID_W-1:0] s_kick_qid,
    input logic             s_ekick_valid,
    input logic             s_ekick_ready,
    input logic [QID_W-1:0] s_ekick_qid,
    input logic             s_reg_valid,
    input logic             m_reg_ack
);

  localparam int AHEAD = 8;

  logic [2**QID_W-1:0] in_svc;
  int                  n_svc;
  int                  reg_wait;
  logic                dsp_fire;
  logic                rpt_fire;

  assign dsp_fire = m_dsp_valid && m_dsp_ready;
  assign rpt_fire = s_rpt_valid && s_rpt_ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int i = 0; i < 2 ** QID_W; i++) begin
        in_svc[i] <= 1'b0;
      end
      n_svc    <= 0;
      reg_wait <= 0;
    end else begin
      if (rpt_fire) begin
        in_svc[s_rpt_qid] <= 1'b0;
      end
      if (dsp_fire) begin
        in_svc[m_dsp_qid] <= 1'b1;
      end
      n_svc    <= n_svc + int'(dsp_fire) - int'(rpt_fire);
      reg_wait <= m_reg_ack ? 0 : (s_reg_valid || reg_wait != 0) ? reg_wait + 1 : 0;
    end
  end

  a_dsp_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_dsp_valid && !m_dsp_ready |=> m_dsp_valid && $stable(
      {m_dsp_qid, m_dsp_pi, m_dsp_burst, m_dsp_cls}
  ))
  else $error("omr_sched_chk: dispatch dropped or changed before ready");

  a_db_hold :
  assert property (@(posedge clk) disable iff (rst)
      s_sqdb_valid && !s_sqdb_ready |=> s_sqdb_valid && $stable(
      {s_sqdb_qid, s_sqdb_pi}
  ))
  else $error("omr_sched_chk: doorbell dropped or changed before ready (register block side)");

  a_kick_hold :
  assert property (@(posedge clk) disable iff (rst)
      s_kick_valid && !s_kick_ready |=> s_kick_valid && $stable(
      s_kick_qid
  ))
  else $error("omr_sched_chk: kick dropped or changed before ready (sender side)");

  a_ekick_hold :
  assert property (@(posedge clk) disable iff (rst)
      s_ekick_valid && !s_ekick_ready |=> s_ekick_valid && $stable(
      s_ekick_qid
  ))
  else $error("omr_sched_chk: error kick dropped or changed before ready (sender side)");

  a_dsp_twice :
  assert property (@(posedge clk) disable iff (rst) dsp_fire |-> !in_svc[m_dsp_qid])
  else $error("omr_sched_chk: queue %0d dispatched while in service", m_dsp_qid);

  a_rpt_svc :
  assert property (@(posedge clk) disable iff (rst) rpt_fire |-> in_svc[s_rpt_qid])
  else $error("omr_sched_chk: report of queue %0d that is not in service", s_rpt_qid);

  a_ahead :
  assert property (@(posedge clk) disable iff (rst) n_svc >= 0 && n_svc <= AHEAD)
  else $error("omr_sched_chk: %0d services outstanding", n_svc);

  a_reg_ack :
  assert property (@(posedge clk) disable iff (rst) reg_wait < 64)
  else $error("omr_sched_chk: register access not answered within 64 cycles");

endmodule

bind omr_sched omr_sched_chk #(
    .QID_W(QID_W)
) u_omr_sched_chk (
    .clk          (clk),
    .rst          (rst),
    .s_sqdb_valid (s_sqdb_valid),
    .s_sqdb_ready (s_sqdb_ready),
    .s_sqdb_qid   (s_sqdb_qid),
    .s_sqdb_pi    (s_sqdb_pi),
    .m_dsp_valid  (m_dsp_valid),
    .m_dsp_ready  (m_dsp_ready),
    .m_dsp_qid    (m_dsp_qid),
    .m_dsp_pi     (m_dsp_pi),
    .m_dsp_burst  (m_dsp_burst),
    .m_dsp_cls    (m_dsp_cls),
    .s_rpt_valid  (s_rpt_valid),
    .s_rpt_ready  (s_rpt_ready),
    .s_rpt_qid    (s_rpt_qid),
    .s_kick_valid (s_kick_valid),
    .s_kick_ready (s_kick_ready),
    .s_kick_qid   (s_kick_qid),
    .s_ekick_valid(s_ekick_valid),
    .s_ekick_ready(s_ekick_ready),
    .s_ekick_qid  (s_ekick_qid),
    .s_reg_valid  (s_reg_valid),
    .m_reg_ack    (m_reg_ack)
);
