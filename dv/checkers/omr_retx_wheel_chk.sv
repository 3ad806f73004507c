// omr_retx_wheel_chk: bound checker of omr_retx_wheel (retransmit timer wheel).
// Channel rules on s_arm and m_exp; no arm before the reset sweep ends; an arm links into the
// slot of the tick computed here, never the slot already detached; a queue is linked at most once (an arm of a linked queue
// fails) and every expiry is of a linked queue (which also catches a cycle in a list); each
// expiry is delivered at the tick its arm asked for: the deadline when it is 1 to
// TIMER_SLOTS - 1 ticks ahead, the next tick when it is due or past, TIMER_SLOTS - 1 ticks
// on when it is farther. Wake-up lists (the scheduler's): the same rules on s_warm and
// m_wake (an entry linked at most once, every wake-up of a linked entry, at the tick of its
// slot), and no wake-up lost: when the tick count moves on, no entry is still linked for the
// tick it leaves.
module omr_retx_wheel_chk #(
    parameter int QP_W        = 14,
    parameter int TIMER_SLOTS = 1024,
    parameter int WAKE_N      = 16448,
    parameter int WQ_W        = 15
) (
    input logic                           clk,
    input logic                           rst,
    input logic                           s_arm_valid,
    input logic                           s_arm_ready,
    input logic [               QP_W-1:0] s_arm_qid,
    input logic [                   15:0] s_arm_dl,
    input logic                           m_exp_valid,
    input logic                           m_exp_ready,
    input logic [               QP_W-1:0] m_exp_qid,
    input logic [                   15:0] now_tick,
    input logic                           init_done,
    input logic [$clog2(TIMER_SLOTS)-1:0] arm_slot,
    input logic                           s_dbg_valid,
    input logic                           s_dbg_ready,
    input logic                           s_dbg_entry,
    input logic                           m_dbg_valid,
    input logic                           s_warm_valid,
    input logic                           s_warm_ready,
    input logic [               WQ_W-1:0] s_warm_qid,
    input logic [                   15:0] s_warm_dl,
    input logic                           m_wake_valid,
    input logic                           m_wake_ready,
    input logic [               WQ_W-1:0] m_wake_qid
);

  localparam int NQ = 1 << QP_W;

  logic        linked [NQ];
  logic [15:0] fire_at[NQ];
  logic [15:0] arm_d;
  logic [15:0] want;

  assign arm_d = 16'(s_arm_dl - now_tick);

  always_comb begin
    if (arm_d == 16'd0 || arm_d[15]) begin
      want = 16'(now_tick + 16'd1);
    end else if (arm_d >= 16'(TIMER_SLOTS)) begin
      want = 16'(now_tick + 16'(TIMER_SLOTS - 1));
    end else begin
      want = s_arm_dl;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int i = 0; i < NQ; i++) begin
        linked[i] <= 1'b0;
      end
    end else begin
      if (m_exp_valid && m_exp_ready) begin
        if (!linked[m_exp_qid]) begin
          $error("omr_retx_wheel_chk: expiry of queue %0d, which is not linked", m_exp_qid);
        end
        if (fire_at[m_exp_qid] != now_tick) begin
          $error("omr_retx_wheel_chk: queue %0d expired at tick %0d, armed for tick %0d",
                 m_exp_qid, now_tick, fire_at[m_exp_qid]);
        end
        linked[m_exp_qid] <= 1'b0;
      end
      if (s_arm_valid && s_arm_ready) begin
        if (linked[s_arm_qid] && !(m_exp_valid && m_exp_ready && m_exp_qid == s_arm_qid)) begin
          $error("omr_retx_wheel_chk: queue %0d armed while linked", s_arm_qid);
        end
        linked[s_arm_qid]  <= 1'b1;
        fire_at[s_arm_qid] <= want;
      end
    end
  end

  // Wake-up entries.
  logic        wlinked  [WAKE_N];
  logic [15:0] wfire_at [WAKE_N];
  logic [15:0] warm_d;
  logic [15:0] wwant;
  logic [15:0] now_prev;

  assign warm_d = 16'(s_warm_dl - now_tick);

  always_comb begin
    if (warm_d == 16'd0 || warm_d[15]) begin
      wwant = 16'(now_tick + 16'd1);
    end else if (warm_d >= 16'(TIMER_SLOTS)) begin
      wwant = 16'(now_tick + 16'(TIMER_SLOTS - 1));
    end else begin
      wwant = s_warm_dl;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int i = 0; i < WAKE_N; i++) begin
        wlinked[i] <= 1'b0;
      end
      now_prev <= 16'd0;
    end else begin
      now_prev <= now_tick;
      // The count moved on from now_prev: every entry linked for that tick was delivered.
      if (now_tick != now_prev) begin
        for (int i = 0; i < WAKE_N; i++) begin
          if (wlinked[i] && wfire_at[i] == now_prev &&
              !(m_wake_valid && m_wake_ready && int'(m_wake_qid) == i)) begin
            $error("omr_retx_wheel_chk: wake-up of queue %0d for tick %0d lost", i, now_prev);
          end
        end
      end
      if (m_wake_valid && m_wake_ready) begin
        if (!wlinked[m_wake_qid]) begin
          $error("omr_retx_wheel_chk: wake-up of queue %0d, which is not linked", m_wake_qid);
        end
        if (wfire_at[m_wake_qid] != now_tick) begin
          $error("omr_retx_wheel_chk: queue %0d woken at tick %0d, linked for tick %0d",
                 m_wake_qid, now_tick, wfire_at[m_wake_qid]);
        end
        wlinked[m_wake_qid] <= 1'b0;
      end
      if (s_warm_valid && s_warm_ready) begin
        if (int'(s_warm_qid) >= WAKE_N) begin
          $error("omr_retx_wheel_chk: wake-up arm of queue %0d, beyond %0d entries", s_warm_qid,
                 WAKE_N);
        end else if (wlinked[s_warm_qid] &&
                     !(m_wake_valid && m_wake_ready && m_wake_qid == s_warm_qid)) begin
          $error("omr_retx_wheel_chk: queue %0d wake-up armed while linked", s_warm_qid);
        end
        wlinked[s_warm_qid]  <= 1'b1;
        wfire_at[s_warm_qid] <= wwant;
      end
    end
  end

  omr_stream_chk #(
      .W  ($bits({s_warm_qid, s_warm_dl})),
      .MSG("omr_retx_wheel_chk: wake-up arm dropped or changed before ready")
  ) a_warm_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(s_warm_valid),
      .ready(s_warm_ready),
      .data ({s_warm_qid, s_warm_dl})
  );

  omr_stream_chk #(
      .W  ($bits(m_wake_qid)),
      .MSG("omr_retx_wheel_chk: wake-up dropped or changed before ready")
  ) a_wake_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_wake_valid),
      .ready(m_wake_ready),
      .data (m_wake_qid)
  );

  a_warm_init :
  assert property (@(posedge clk) disable iff (rst) s_warm_ready |-> init_done)
  else $error("omr_retx_wheel_chk: wake-up arm taken before the reset sweep ended");

  omr_stream_chk #(
      .W  ($bits({s_arm_qid, s_arm_dl})),
      .MSG("omr_retx_wheel_chk: arm dropped or changed before ready")
  ) a_arm_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(s_arm_valid),
      .ready(s_arm_ready),
      .data ({s_arm_qid, s_arm_dl})
  );

  omr_stream_chk #(
      .W  ($bits(m_exp_qid)),
      .MSG("omr_retx_wheel_chk: expiry dropped or changed before ready")
  ) a_exp_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_exp_valid),
      .ready(m_exp_ready),
      .data (m_exp_qid)
  );

  a_arm_init :
  assert property (@(posedge clk) disable iff (rst) s_arm_ready |-> init_done)
  else $error("omr_retx_wheel_chk: arm taken before the reset sweep ended");

  a_exp_init :
  assert property (@(posedge clk) disable iff (rst) m_exp_valid |-> init_done)
  else $error("omr_retx_wheel_chk: expiry before the reset sweep ended");

  a_arm_slot :
  assert property (@(posedge clk) disable iff (rst)
      s_arm_valid && s_arm_ready |-> arm_slot == want[$clog2(
      TIMER_SLOTS
  )-1:0] && arm_slot != now_tick[$clog2(
      TIMER_SLOTS
  )-1:0])
  else $error("omr_retx_wheel_chk: arm linked into a slot other than its tick's");

  // Debug read port: one read at a time, answered two cycles after it was taken and only
  // then; a slot read's cycle takes no arm.
  a_dbg_answer :
  assert property (@(posedge clk) disable iff (rst) s_dbg_valid && s_dbg_ready |-> ##2 m_dbg_valid)
  else $error("omr_retx_wheel_chk: debug read not answered two cycles after it was taken");

  a_dbg_only :
  assert property (@(posedge clk) disable iff (rst) m_dbg_valid |-> $past(
      s_dbg_valid && s_dbg_ready, 2
  ))
  else $error("omr_retx_wheel_chk: debug answer without a read taken two cycles before");

  a_dbg_one :
  assert property (@(posedge clk) disable iff (rst)
      s_dbg_valid && s_dbg_ready |=> !s_dbg_ready ##1 !s_dbg_ready)
  else $error("omr_retx_wheel_chk: a debug read taken before the last one was answered");

  a_dbg_no_arm :
  assert property (@(posedge clk) disable iff (rst)
      s_dbg_valid && s_dbg_ready && !s_dbg_entry |-> !s_arm_ready)
  else $error("omr_retx_wheel_chk: an arm taken in a debug slot read's cycle");

endmodule

bind omr_retx_wheel omr_retx_wheel_chk #(
    .QP_W       (QP_W),
    .TIMER_SLOTS(TIMER_SLOTS),
    .WAKE_N     (WAKE_N),
    .WQ_W       (WQ_W)
) u_omr_retx_wheel_chk (
    .clk         (clk),
    .rst         (rst),
    .s_arm_valid (s_arm_valid),
    .s_arm_ready (s_arm_ready),
    .s_arm_qid   (s_arm_qid),
    .s_arm_dl    (s_arm_dl),
    .m_exp_valid (m_exp_valid),
    .m_exp_ready (m_exp_ready),
    .m_exp_qid   (m_exp_qid),
    .now_tick    (now_tick),
    .init_done   (init_done),
    .arm_slot    (arm_slot),
    .s_dbg_valid (s_dbg_valid),
    .s_dbg_ready (s_dbg_ready),
    .s_dbg_entry (s_dbg_entry),
    .m_dbg_valid (m_dbg_valid),
    .s_warm_valid(s_warm_valid),
    .s_warm_ready(s_warm_ready),
    .s_warm_qid  (s_warm_qid),
    .s_warm_dl   (s_warm_dl),
    .m_wake_valid(m_wake_valid),
    .m_wake_ready(m_wake_ready),
    .m_wake_qid  (m_wake_qid)
);
