// omr_cq_err_chk: bound checker of omr_cq_err (error controller).
// One report taken at a time into the intake queue (one-hot grant); one context request at a time,
// the writes only of the error group, first STATE = ERR_PEND, then STATE = ERROR; the fence
// request only after the first write's response, the ERROR write only after the fence's
// answer, the kick and the RQ flush only after the ERROR write's response; a broken queue is
// never written. The ERR_SYN written is the taken
// report's code, or OMR_ERR_FLUSH for a scatter error on the responder's source (its cause is
// on the failed message's own CQE, so the flushes must not repeat it), OMR_ERR_CQ_OVERFLOW for
// a queue of an overflowed CQ (s_ovf); never OMR_ERR_NONE.
`include "omr_defs.vh"

module omr_cq_err_chk (
    input logic        clk,
    input logic        rst,
    input logic [ 6:0] s_err_ready,
    input logic        s_ovf_ready,
    input logic [55:0] s_err_code,
    input logic [ 3:0] st_reg,
    input logic        m_ctx_req_valid,
    input logic [ 2:0] m_ctx_req_op,
    input logic [ 7:0] state_byte,
    input logic [ 7:0] syn_byte,
    input logic        m_ekick_valid,
    input logic        m_rqflush_valid,
    input logic        m_fence_valid,
    input logic        s_fence_done,
    input logic        broken_reg,
    input logic        load
);

  localparam logic [3:0] S_IDLE = 4'd0;
  localparam logic [3:0] S_WRP = 4'd3;
  localparam logic [3:0] S_WRPW = 4'd4;
  localparam logic [3:0] S_FNW = 4'd6;
  localparam logic [3:0] S_WR = 4'd7;
  localparam logic [3:0] S_WRW = 4'd8;

  // Syndromes expected for the reports taken, in order, from the grant and code at the take;
  // the report being handled takes the oldest when the controller leaves idle.
  logic [7:0] exp_q   [$];
  logic [7:0] exp_syn;
  always_ff @(posedge clk) begin
    if (rst) begin
      exp_q.delete();
    end else begin
      if (load) begin
        exp_syn <= exp_q.pop_front();
      end
      if (s_ovf_ready) begin
        exp_q.push_back(`OMR_ERR_CQ_OVERFLOW);
      end else if (s_err_ready != 0) begin
        for (int s = 0; s < 7; s++) begin
          if (s_err_ready[s]) begin
            exp_q.push_back(
                (s == `OMR_ESRC_RESP && s_err_code[8*s+:8] == `OMR_ERR_AXI_SCATTER) ?
                            `OMR_ERR_FLUSH : s_err_code[8*s+:8]);
          end
        end
      end
    end
  end

  a_grant :
  assert property (@(posedge clk) disable iff (rst) $onehot0({s_ovf_ready, s_err_ready}))
  else $error("omr_cq_err_chk: grant not one-hot");

  a_load_taken :
  assert property (@(posedge clk) disable iff (rst) load |-> exp_q.size() != 0)
  else $error("omr_cq_err_chk: report handled that was never taken");

  a_write_state :
  assert property (@(posedge clk) disable iff (rst)
      m_ctx_req_valid && m_ctx_req_op == `OMR_CTX_OP_WRITE |->
      ((st_reg == S_WRP && state_byte == `OMR_QPS_ERR_PEND) ||
       (st_reg == S_WR && state_byte == `OMR_QPS_ERROR)) && !broken_reg)
  else
    $error("omr_cq_err_chk: context write that is not STATE = ERR_PEND or ERROR of a known queue");

  a_fence_after :
  assert property (@(posedge clk) disable iff (rst) $rose(
      m_fence_valid
  ) |-> $past(
      st_reg
  ) == S_WRPW)
  else $error("omr_cq_err_chk: fence request before the ERR_PEND write completed");

  a_error_after_fence :
  assert property (@(posedge clk) disable iff (rst) st_reg == S_WR && $past(
      st_reg
  ) != S_WR |-> $past(
      st_reg
  ) == S_FNW && $past(
      s_fence_done
  ))
  else $error("omr_cq_err_chk: ERROR written before the fence's answer");

  a_write_syn :
  assert property (@(posedge clk) disable iff (rst)
      m_ctx_req_valid && m_ctx_req_op == `OMR_CTX_OP_WRITE |->
      syn_byte == exp_syn && syn_byte != `OMR_ERR_NONE)
  else $error("omr_cq_err_chk: ERR_SYN 0x%02h written, expected 0x%02h", syn_byte, exp_syn);

  a_kick_after :
  assert property (@(posedge clk) disable iff (rst) $rose(m_ekick_valid) |-> $past(st_reg) == S_WRW)
  else $error("omr_cq_err_chk: kick before the error-group write completed");

  a_flush_not_broken :
  assert property (@(posedge clk) disable iff (rst)
      (m_ekick_valid || m_rqflush_valid) |-> !broken_reg)
  else $error("omr_cq_err_chk: flush of a broken queue");

endmodule

bind omr_cq_err omr_cq_err_chk u_omr_cq_err_chk (
    .clk            (clk),
    .rst            (rst),
    .s_err_ready    (s_err_ready),
    .s_ovf_ready    (s_ovf_ready),
    .s_err_code     (s_err_code),
    .st_reg         (st_reg),
    .m_ctx_req_valid(m_ctx_req_valid),
    .m_ctx_req_op   (m_ctx_req_op),
    .state_byte     (m_ctx_req_wdata[`OMR_CX_STATE+:8]),
    .syn_byte       (m_ctx_req_wdata[`OMR_CX_ERR_SYN+:8]),
    .m_ekick_valid  (m_ekick_valid),
    .m_rqflush_valid(m_rqflush_valid),
    .m_fence_valid  (m_fence_valid),
    .s_fence_done   (s_fence_done),
    .broken_reg     (broken_reg),
    .load           (load)
);
