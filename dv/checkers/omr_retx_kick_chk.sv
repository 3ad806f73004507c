// omr_retx_kick_chk: bound checker of omr_retx_kick (the scheduler kick queue of requester
// retransmission). Against the checker's own unbounded counts of the context writes and
// rewinds pushed and taken, and its own FIFO of the kicks pushed with the counts at their push:
// a kick is offered only once every write and rewind pushed up to its push cycle has been
// taken (a_kick_order), and it is offered as soon as they have (a_kick_prompt: no kick is held
// without a reason, which could leave a queue parked), in push order with its queue and kind
// (a_kick_data). No push while full, the writes and rewinds outstanding within the depths of
// admission's write queue and the rewind buffer, and the offer held until taken.
module omr_retx_kick_chk #(
    parameter int QID_W = 15,
    parameter int WQ_N  = 4,
    parameter int RQ_N  = 2
) (
    input logic             clk,
    input logic             rst,
    input logic             s_push,
    input logic             s_ready,
    input logic [QID_W-1:0] s_qid,
    input logic             s_rwd,
    input logic             wq_push,
    input logic             wq_iss,
    input logic             rwd_push,
    input logic             rwd_take,
    input logic             m_valid,
    input logic             m_ready,
    input logic [QID_W-1:0] m_qid,
    input logic             m_rwd
);

  typedef struct {
    logic [QID_W-1:0] qid;
    logic             rwd;
    longint unsigned  w;
    longint unsigned  r;
  } kick_t;

  kick_t           q      [$];
  longint unsigned w_in;
  longint unsigned w_iss;
  longint unsigned r_in;
  longint unsigned r_take;
  logic            due;

  a_push_room :
  assert property (@(posedge clk) disable iff (rst) s_push |-> s_ready)
  else $error("omr_retx_kick_chk: a kick pushed into a full queue");

  omr_stream_chk #(
      .W  (QID_W + 1),
      .MSG("omr_retx_kick_chk: a kick offered was withdrawn or changed")
  ) a_m_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_valid),
      .ready(m_ready),
      .data ({m_qid, m_rwd})
  );

  always @(posedge clk) begin
    if (rst) begin
      q.delete();
      w_in   = 0;
      w_iss  = 0;
      r_in   = 0;
      r_take = 0;
    end else begin
      // The head kick of the checker's FIFO is due when every write and rewind pushed up to
      // its push cycle was taken in an earlier cycle (the counts are updated below).
      due = (q.size() != 0) && (w_iss >= q[0].w) && (r_take >= q[0].r);
      a_kick_order :
      assert (!m_valid || due)
      else
        $error(
            "omr_retx_kick_chk: kick of queue %0d offered before its writes (%0d of %0d taken) %s",
            m_qid,
            w_iss,
            (q.size() != 0) ? q[0].w : 0,
            "or rewinds were taken"
        );
      a_kick_prompt :
      assert (m_valid || !due)
      else
        $error(
            "omr_retx_kick_chk: kick of queue %0d held with its writes and rewinds taken", q[0].qid
        );
      if (m_valid && m_ready) begin
        a_kick_data :
        assert (q.size() != 0 && m_qid == q[0].qid && m_rwd == q[0].rwd)
        else
          $error("omr_retx_kick_chk: kick of queue %0d kind %0d out of push order", m_qid, m_rwd);
        if (q.size() != 0) void'(q.pop_front());
      end
      if (wq_push) w_in++;
      if (wq_iss) w_iss++;
      if (rwd_push) r_in++;
      if (rwd_take) r_take++;
      a_wq_depth :
      assert (w_iss <= w_in && w_in - w_iss <= 64'(WQ_N))
      else $error("omr_retx_kick_chk: %0d writes outstanding (depth %0d)", w_in - w_iss, WQ_N);
      a_rq_depth :
      assert (r_take <= r_in && r_in - r_take <= 64'(RQ_N))
      else $error("omr_retx_kick_chk: %0d rewinds outstanding (depth %0d)", r_in - r_take, RQ_N);
      if (s_push) q.push_back('{qid: s_qid, rwd: s_rwd, w: w_in, r: r_in});
    end
  end

endmodule

bind omr_retx_kick omr_retx_kick_chk #(
    .QID_W(QID_W),
    .WQ_N (WQ_N),
    .RQ_N (RQ_N)
) u_omr_retx_kick_chk (
    .clk     (clk),
    .rst     (rst),
    .s_push  (s_push),
    .s_ready (s_ready),
    .s_qid   (s_qid),
    .s_rwd   (s_rwd),
    .wq_push (wq_push),
    .wq_iss  (wq_iss),
    .rwd_push(rwd_push),
    .rwd_take(rwd_take),
    .m_valid (m_valid),
    .m_ready (m_ready),
    .m_qid   (m_qid),
    .m_rwd   (m_rwd)
);
