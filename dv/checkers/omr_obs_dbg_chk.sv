// omr_obs_dbg_chk: bound checker of omr_obs_dbg (the debug window).
// Requests only while busy, to one unit at a time; the context request held with its fields
// until taken; an answer only from the unit asked, while its read is in flight; a range
// refusal issues no request; busy ends only with an answer or a refusal; the wait of targets
// 2 to 7, from the start to the answer, within the Observability chapter's bounds (24 cycles
// for the descriptor cache and the key unit, 8 for the timer wheel).
module omr_obs_dbg_chk #(
    parameter int QID_W = 15
) (
    input logic             clk,
    input logic             rst,
    input logic             start,
    input logic             busy_reg,
    input logic             bad_reg,
    input logic [      2:0] tgt_reg,
    input logic             done,
    input logic             m_ctx_req_valid,
    input logic             m_ctx_req_ready,
    input logic [QID_W-1:0] m_ctx_req_qid,
    input logic [      2:0] m_ctx_req_op,
    input logic             s_ctx_rsp_valid,
    input logic             m_desc_req,
    input logic             s_desc_valid,
    input logic             m_ktu_req,
    input logic             s_ktu_valid,
    input logic             m_whl_req,
    input logic             s_whl_valid
);

  localparam int DESC_WAIT = 24;
  localparam int KTU_WAIT = 24;
  localparam int WHL_WAIT = 8;

  int unsigned wait_cnt;
  logic        in_flight;  // a unit request was issued and not yet answered

  always_ff @(posedge clk) begin
    if (rst) begin
      wait_cnt  <= 0;
      in_flight <= 1'b0;
    end else begin
      wait_cnt <= busy_reg ? wait_cnt + 1 : 0;
      if (m_desc_req || m_ktu_req || m_whl_req || (m_ctx_req_valid && m_ctx_req_ready)) begin
        in_flight <= 1'b1;
      end else if (done) begin
        in_flight <= 1'b0;
      end
    end
  end

  a_one_req :
  assert property (@(posedge clk) disable iff (rst) $onehot0(
      {m_desc_req, m_ktu_req, m_whl_req, m_ctx_req_valid}
  ))
  else $error("omr_obs_dbg_chk: requests to two units at once");

  a_req_busy :
  assert property (@(posedge clk) disable iff (rst)
      (m_desc_req || m_ktu_req || m_whl_req || m_ctx_req_valid) |-> busy_reg && !bad_reg)
  else $error("omr_obs_dbg_chk: a request while idle or after a range refusal");

  omr_stream_chk #(
      .W  ($bits({m_ctx_req_qid, m_ctx_req_op})),
      .MSG("omr_obs_dbg_chk: context request withdrawn or changed before it was taken")
  ) a_ctx_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_ctx_req_valid),
      .ready(m_ctx_req_ready),
      .data ({m_ctx_req_qid, m_ctx_req_op})
  );

  a_desc_ans :
  assert property (@(posedge clk) disable iff (rst)
      s_desc_valid |-> in_flight && (tgt_reg == 3'd2 || tgt_reg == 3'd3))
  else $error("omr_obs_dbg_chk: descriptor answer without its read in flight");

  a_ktu_ans :
  assert property (@(posedge clk) disable iff (rst)
      s_ktu_valid |-> in_flight && (tgt_reg == 3'd4 || tgt_reg == 3'd5))
  else $error("omr_obs_dbg_chk: key unit answer without its read in flight");

  a_whl_ans :
  assert property (@(posedge clk) disable iff (rst)
      s_whl_valid |-> in_flight && (tgt_reg == 3'd6 || tgt_reg == 3'd7))
  else $error("omr_obs_dbg_chk: timer wheel answer without its read in flight");

  a_ctx_ans :
  assert property (@(posedge clk) disable iff (rst)
      s_ctx_rsp_valid |-> in_flight && (tgt_reg == 3'd0 || tgt_reg == 3'd1))
  else $error("omr_obs_dbg_chk: context answer without its read in flight");

  a_busy_end :
  assert property (@(posedge clk) disable iff (rst) $fell(busy_reg) |-> $past(done))
  else $error("omr_obs_dbg_chk: busy ended without an answer");

  a_wait_desc :
  assert property (@(posedge clk) disable iff (rst)
      busy_reg && (tgt_reg == 3'd2 || tgt_reg == 3'd3) |-> wait_cnt < DESC_WAIT)
  else $error("omr_obs_dbg_chk: descriptor read waited %0d cycles", wait_cnt);

  a_wait_ktu :
  assert property (@(posedge clk) disable iff (rst)
      busy_reg && (tgt_reg == 3'd4 || tgt_reg == 3'd5) |-> wait_cnt < KTU_WAIT)
  else $error("omr_obs_dbg_chk: key unit read waited %0d cycles", wait_cnt);

  a_wait_whl :
  assert property (@(posedge clk) disable iff (rst)
      busy_reg && (tgt_reg == 3'd6 || tgt_reg == 3'd7) |-> wait_cnt < WHL_WAIT)
  else $error("omr_obs_dbg_chk: timer wheel read waited %0d cycles", wait_cnt);

endmodule

bind omr_obs_dbg omr_obs_dbg_chk #(
    .QID_W(QID_W)
) u_omr_obs_dbg_chk (
    .clk            (clk),
    .rst            (rst),
    .start          (start),
    .busy_reg       (busy_reg),
    .bad_reg        (bad_reg),
    .tgt_reg        (tgt_reg),
    .done           (done),
    .m_ctx_req_valid(m_ctx_req_valid),
    .m_ctx_req_ready(m_ctx_req_ready),
    .m_ctx_req_qid  (m_ctx_req_qid),
    .m_ctx_req_op   (m_ctx_req_op),
    .s_ctx_rsp_valid(s_ctx_rsp_valid),
    .m_desc_req     (m_desc_req),
    .s_desc_valid   (s_desc_valid),
    .m_ktu_req      (m_ktu_req),
    .s_ktu_valid    (s_ktu_valid),
    .m_whl_req      (m_whl_req),
    .s_whl_valid    (s_whl_valid)
);
