// omr_sched_chk: bound checker of omr_sched (the doorbell scheduler's ports).
// Channel rules, no queue dispatched while it is in service, reports only for queues in
// service, at most OMR_SCHED_AHEAD services outstanding, register accesses answered.
// Rate-limiter wake-up: channel rules on m_warm and s_wake, an arm pushed only into an arm
// FIFO with room (none dropped), no queue armed while its wake-up entry is linked (armed and
// its wake-up not yet taken), no wake-up of a queue that is not armed, and no dispatch of a
// queue parked on tokens (a no-tokens report) before its wake-up, an error kick or a queue
// table command (the model clears every queue's park on a table command: never a false
// error). Invalidation: channel rules on s_inv, and the dispatch read (dr_*) of a queue
// invalidated (created again) returns producer index 0 until a doorbell of it enters the
// doorbell FIFO.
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
    input logic             s_kick_rwd,
    input logic             s_ekick_valid,
    input logic             s_ekick_ready,
    input logic [QID_W-1:0] s_ekick_qid,
    input logic             s_inv_valid,
    input logic             s_inv_ready,
    input logic [QID_W-1:0] s_inv_qid,
    input logic             s_reg_valid,
    input logic             s_reg_we,
    input logic [     11:0] s_reg_addr,
    input logic             m_reg_ack,
    input logic [      2:0] s_rpt_reason,
    input logic             m_warm_valid,
    input logic             m_warm_ready,
    input logic [QID_W-1:0] m_warm_qid,
    input logic [     15:0] m_warm_dl,
    input logic             s_wake_valid,
    input logic             s_wake_ready,
    input logic [QID_W-1:0] s_wake_qid,
    input logic             arm_valid,
    input logic             arm_ready,
    input logic             dr_en,
    input logic [QID_W-1:0] dr_qid,
    input logic [     15:0] dr_pi
);

  localparam int AHEAD = 8;
  localparam logic [2:0] RPT_TOKENS = 3'd3;
  localparam logic [11:0] R_QT_CMD = 12'h048;

  logic [2**QID_W-1:0] armed;
  logic [2**QID_W-1:0] tpark;
  logic                warm_fire;
  logic                wake_fire;

  assign warm_fire = m_warm_valid && m_warm_ready;
  assign wake_fire = s_wake_valid && s_wake_ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int i = 0; i < 2 ** QID_W; i++) begin
        armed[i] <= 1'b0;
        tpark[i] <= 1'b0;
      end
    end else begin
      if (wake_fire) begin
        if (!armed[s_wake_qid]) begin
          $error("omr_sched_chk: wake-up of queue %0d, which is not armed", s_wake_qid);
        end
        armed[s_wake_qid] <= 1'b0;
        tpark[s_wake_qid] <= 1'b0;
      end
      if (warm_fire) begin
        if (armed[m_warm_qid] && !(wake_fire && s_wake_qid == m_warm_qid)) begin
          $error("omr_sched_chk: queue %0d armed while its wake-up entry is linked", m_warm_qid);
        end
        armed[m_warm_qid] <= 1'b1;
      end
      if (s_reg_valid && s_reg_we && s_reg_addr == R_QT_CMD) begin
        for (int i = 0; i < 2 ** QID_W; i++) begin
          tpark[i] <= 1'b0;
        end
      end else begin
        if (s_ekick_valid && s_ekick_ready) begin
          tpark[s_ekick_qid] <= 1'b0;
        end
        if (s_inv_valid && s_inv_ready) begin
          tpark[s_inv_qid] <= 1'b0;
        end
        if (s_rpt_valid && s_rpt_ready && s_rpt_reason == RPT_TOKENS) begin
          tpark[s_rpt_qid] <= 1'b1;
        end
      end
    end
  end

  // The model clears the park at every wake-up, so after a wake-up that was not due (the
  // queue stays parked and is armed again) the queue is no longer checked here.
  a_tpark_dsp :
  assert property (@(posedge clk) disable iff (rst) m_dsp_valid && m_dsp_ready |-> !(tpark[
      m_dsp_qid] && armed[m_dsp_qid]))
  else $error("omr_sched_chk: queue %0d dispatched while parked on tokens", m_dsp_qid);

  a_arm_room :
  assert property (@(posedge clk) disable iff (rst) arm_valid |-> arm_ready)
  else $error("omr_sched_chk: wake-up arm pushed into a full arm FIFO (arm lost)");

  omr_stream_chk #(
      .W  ($bits({m_warm_qid, m_warm_dl})),
      .MSG("omr_sched_chk: wake-up arm dropped or changed before ready")
  ) a_warm_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_warm_valid),
      .ready(m_warm_ready),
      .data ({m_warm_qid, m_warm_dl})
  );

  omr_stream_chk #(
      .W  ($bits(s_wake_qid)),
      .MSG("omr_sched_chk: wake-up dropped or changed before ready (sender side)")
  ) a_wake_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(s_wake_valid),
      .ready(s_wake_ready),
      .data (s_wake_qid)
  );

  // Queues invalidated and not rung since: their producer index is 0.
  logic [2**QID_W-1:0] inv_new;
  logic                dr_chk;
  logic [   QID_W-1:0] dr_chk_qid;

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int i = 0; i < 2 ** QID_W; i++) begin
        inv_new[i] <= 1'b0;
      end
    end else begin
      if (s_sqdb_valid && s_sqdb_ready) begin
        inv_new[s_sqdb_qid] <= 1'b0;
      end
      if (s_inv_valid && s_inv_ready) begin
        inv_new[s_inv_qid] <= 1'b1;
      end
    end
  end

  // The dispatch read answers the cycle after dr_en.
  always_ff @(posedge clk) begin
    if (rst) begin
      dr_chk <= 1'b0;
    end else begin
      dr_chk <= dr_en && inv_new[dr_qid];
    end
    dr_chk_qid <= dr_qid;
  end

  a_inv_pi :
  assert property (@(posedge clk) disable iff (rst) dr_chk |-> dr_pi == 16'd0)
  else
    $error(
        "omr_sched_chk: dispatch read of queue %0d gave producer index %0d after its INVAL",
        dr_chk_qid,
        dr_pi
    );

  omr_stream_chk #(
      .W  ($bits(s_inv_qid)),
      .MSG("omr_sched_chk: invalidation dropped or changed before ready (sender side)")
  ) a_inv_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(s_inv_valid),
      .ready(s_inv_ready),
      .data (s_inv_qid)
  );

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

  omr_stream_chk #(
      .W  ($bits({m_dsp_qid, m_dsp_pi, m_dsp_burst, m_dsp_cls})),
      .MSG("omr_sched_chk: dispatch dropped or changed before ready")
  ) a_dsp_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_dsp_valid),
      .ready(m_dsp_ready),
      .data ({m_dsp_qid, m_dsp_pi, m_dsp_burst, m_dsp_cls})
  );

  omr_stream_chk #(
      .W  ($bits({s_sqdb_qid, s_sqdb_pi})),
      .MSG("omr_sched_chk: doorbell dropped or changed before ready (register block side)")
  ) a_db_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(s_sqdb_valid),
      .ready(s_sqdb_ready),
      .data ({s_sqdb_qid, s_sqdb_pi})
  );

  omr_stream_chk #(
      .W  ($bits({s_kick_qid, s_kick_rwd})),
      .MSG("omr_sched_chk: kick dropped or changed before ready (sender side)")
  ) a_kick_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(s_kick_valid),
      .ready(s_kick_ready),
      .data ({s_kick_qid, s_kick_rwd})
  );

  omr_stream_chk #(
      .W  ($bits(s_ekick_qid)),
      .MSG("omr_sched_chk: error kick dropped or changed before ready (sender side)")
  ) a_ekick_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(s_ekick_valid),
      .ready(s_ekick_ready),
      .data (s_ekick_qid)
  );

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
    .s_kick_rwd   (s_kick_rwd),
    .s_ekick_valid(s_ekick_valid),
    .s_ekick_ready(s_ekick_ready),
    .s_ekick_qid  (s_ekick_qid),
    .s_inv_valid  (s_inv_valid),
    .s_inv_ready  (s_inv_ready),
    .s_inv_qid    (s_inv_qid),
    .s_reg_valid  (s_reg_valid),
    .s_reg_we     (s_reg_we),
    .s_reg_addr   (s_reg_addr[11:0]),
    .m_reg_ack    (m_reg_ack),
    .s_rpt_reason (s_rpt_reason),
    .m_warm_valid (m_warm_valid),
    .m_warm_ready (m_warm_ready),
    .m_warm_qid   (m_warm_qid),
    .m_warm_dl    (m_warm_dl),
    .s_wake_valid (s_wake_valid),
    .s_wake_ready (s_wake_ready),
    .s_wake_qid   (s_wake_qid),
    .arm_valid    (arm_valid),
    .arm_ready    (arm_ready),
    .dr_en        (dr_en),
    .dr_qid       (dr_qid),
    .dr_pi        (dr_pi)
);
