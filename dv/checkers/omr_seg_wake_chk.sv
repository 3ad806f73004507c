// omr_seg_wake_chk: bound checker of omr_seg_wake (the wake tick of no-tokens reports).
// Channel rules on both sides; a TOKENS report carries a rate that is not zero and a deficit
// that is not zero; each TOKENS report leaving carries tick + ceil(deficit / rate), computed
// here with the language's division from the fields it entered with (reports of one reason
// keep their order through the unit); every other report leaves with the fields it entered
// with; the result FIFO is pushed only with room and the side FIFO only with room.
module omr_seg_wake_chk #(
    parameter int QID_W = 15
) (
    input logic             clk,
    input logic             rst,
    input logic             s_rpt_valid,
    input logic             s_rpt_ready,
    input logic [QID_W-1:0] s_rpt_qid,
    input logic [     15:0] s_rpt_ci,
    input logic [      2:0] s_rpt_reason,
    input logic [     12:0] s_rpt_tok_def,
    input logic [     15:0] s_rpt_rate,
    input logic [     15:0] s_rpt_tick,
    input logic             m_rpt_valid,
    input logic             m_rpt_ready,
    input logic [QID_W-1:0] m_rpt_qid,
    input logic [     15:0] m_rpt_ci,
    input logic [      2:0] m_rpt_reason,
    input logic [     15:0] m_rpt_wake,
    input logic             res_push,
    input logic             res_ready,
    input logic             tok_take,
    input logic             side_ready
);

  localparam logic [2:0] RPT_TOKENS = 3'd3;

  typedef struct packed {
    logic [QID_W-1:0] qid;
    logic [15:0]      ci;
    logic [15:0]      wake;
  } exp_t;

  exp_t exp_tok  [$];
  logic in_fire;
  logic out_fire;

  assign in_fire  = s_rpt_valid && s_rpt_ready;
  assign out_fire = m_rpt_valid && m_rpt_ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      exp_tok.delete();
    end else begin
      if (in_fire && s_rpt_reason == RPT_TOKENS) begin
        exp_t        e;
        int unsigned q;
        q      = (int'(s_rpt_tok_def) + int'(s_rpt_rate) - 1) / int'(s_rpt_rate);
        e.qid  = s_rpt_qid;
        e.ci   = s_rpt_ci;
        e.wake = 16'(int'(s_rpt_tick) + q);
        exp_tok.push_back(e);
      end
      if (out_fire && m_rpt_reason == RPT_TOKENS) begin
        if (exp_tok.size() == 0) begin
          $error("omr_seg_wake_chk: TOKENS report of queue %0d out with none in", m_rpt_qid);
        end else begin
          exp_t e;
          e = exp_tok.pop_front();
          if (e.qid != m_rpt_qid || e.ci != m_rpt_ci || e.wake != m_rpt_wake) begin
            $error(
                "omr_seg_wake_chk: TOKENS report queue %0d ci %0d wake %0d, expected %0d %0d %0d",
                m_rpt_qid, m_rpt_ci, m_rpt_wake, e.qid, e.ci, e.wake);
          end
        end
      end
    end
  end

  omr_stream_chk #(
      .W  ($bits({s_rpt_qid, s_rpt_ci, s_rpt_reason, s_rpt_tok_def, s_rpt_rate, s_rpt_tick})),
      .MSG("omr_seg_wake_chk: report dropped or changed before ready (sender side)")
  ) a_in_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(s_rpt_valid),
      .ready(s_rpt_ready),
      .data ({s_rpt_qid, s_rpt_ci, s_rpt_reason, s_rpt_tok_def, s_rpt_rate, s_rpt_tick})
  );

  omr_stream_chk #(
      .W  ($bits({m_rpt_qid, m_rpt_ci, m_rpt_reason, m_rpt_wake})),
      .MSG("omr_seg_wake_chk: report dropped or changed before ready")
  ) a_out_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_rpt_valid),
      .ready(m_rpt_ready),
      .data ({m_rpt_qid, m_rpt_ci, m_rpt_reason, m_rpt_wake})
  );

  // A report that passes by leaves in the cycle it is taken, with its fields.
  a_pass :
  assert property (@(posedge clk) disable iff (rst)
      in_fire && s_rpt_reason != RPT_TOKENS |-> out_fire && m_rpt_qid == s_rpt_qid &&
      m_rpt_ci == s_rpt_ci && m_rpt_reason == s_rpt_reason)
  else $error("omr_seg_wake_chk: a report passing by left changed or not at once");

  a_tok_args :
  assert property (@(posedge clk) disable iff (rst)
      in_fire && s_rpt_reason == RPT_TOKENS |-> s_rpt_rate != 16'd0 && s_rpt_tok_def != 13'd0)
  else $error("omr_seg_wake_chk: TOKENS report with a zero rate or deficit");

  a_res_room :
  assert property (@(posedge clk) disable iff (rst) res_push |-> res_ready)
  else $error("omr_seg_wake_chk: result pushed into a full FIFO");

  a_side_room :
  assert property (@(posedge clk) disable iff (rst) tok_take |-> side_ready)
  else $error("omr_seg_wake_chk: report fields pushed into a full FIFO");

endmodule

bind omr_seg_wake omr_seg_wake_chk #(
    .QID_W(QID_W)
) u_omr_seg_wake_chk (
    .clk          (clk),
    .rst          (rst),
    .s_rpt_valid  (s_rpt_valid),
    .s_rpt_ready  (s_rpt_ready),
    .s_rpt_qid    (s_rpt_qid),
    .s_rpt_ci     (s_rpt_ci),
    .s_rpt_reason (s_rpt_reason),
    .s_rpt_tok_def(s_rpt_tok_def),
    .s_rpt_rate   (s_rpt_rate),
    .s_rpt_tick   (s_rpt_tick),
    .m_rpt_valid  (m_rpt_valid),
    .m_rpt_ready  (m_rpt_ready),
    .m_rpt_qid    (m_rpt_qid),
    .m_rpt_ci     (m_rpt_ci),
    .m_rpt_reason (m_rpt_reason),
    .m_rpt_wake   (m_rpt_wake),
    .res_push     (res_push),
    .res_ready    (res_ready),
    .tok_take     (tok_take),
    .side_ready   (side_ready)
);
