// omr_ctx_client_chk: protocol checker of one omr_ctx client port, instantiated by
// omr_ctx_port_chk. Request: valid held and payload stable until ready, opcode legal.
// Response (no ready): never more responses than accepted requests, so a response never
// exceeds the space the client reserved; valid, ready, tag and error flag never unknown.
module omr_ctx_client_chk #(
    parameter int    QID_W = 15,
    parameter string NAME  = "client"
) (
    input logic             clk,
    input logic             rst,
    input logic             req_valid,
    input logic             req_ready,
    input logic [QID_W-1:0] req_qid,
    input logic [      2:0] req_op,
    input logic [      7:0] req_tag,
    input logic [   1023:0] req_wdata,
    input logic [    127:0] req_wmask,
    input logic             rsp_valid,
    input logic [      7:0] rsp_tag,
    input logic             rsp_err
);

  // Requests accepted and not yet answered, before this cycle's transfers.
  int unsigned outstanding;
  int unsigned outstanding_now;

  assign outstanding_now = outstanding + ((req_valid && req_ready) ? 1 : 0);

  always_ff @(posedge clk) begin
    if (rst) begin
      outstanding <= 0;
    end else begin
      outstanding <= outstanding_now - (rsp_valid ? 1 : 0);
    end
  end

  a_req_hold :
  assert property (@(posedge clk) disable iff (rst) req_valid && !req_ready |=> req_valid)
  else $error("omr_ctx_client_chk %s: request valid dropped before ready", NAME);

  a_req_stable :
  assert property (@(posedge clk) disable iff (rst) req_valid && !req_ready |=> $stable(
      req_qid
  ) && $stable(
      req_op
  ) && $stable(
      req_tag
  ) && $stable(
      req_wdata
  ) && $stable(
      req_wmask
  ))
  else $error("omr_ctx_client_chk %s: request payload changed before ready", NAME);

  a_req_op :
  assert property (@(posedge clk) disable iff (rst) req_valid |-> req_op <= 3'd5)
  else $error("omr_ctx_client_chk %s: request with an undefined opcode", NAME);

  a_ready_known :
  assert property (@(posedge clk) disable iff (rst) !$isunknown(req_ready))
  else $error("omr_ctx_client_chk %s: req_ready unknown", NAME);

  a_rsp_valid_known :
  assert property (@(posedge clk) disable iff (rst) !$isunknown(rsp_valid))
  else $error("omr_ctx_client_chk %s: rsp_valid unknown", NAME);

  a_rsp_fields_known :
  assert property (@(posedge clk) disable iff (rst) rsp_valid |-> !$isunknown({rsp_tag, rsp_err}))
  else $error("omr_ctx_client_chk %s: response tag or error flag unknown", NAME);

  a_rsp_credit :
  assert property (@(posedge clk) disable iff (rst) rsp_valid |-> outstanding_now > 0)
  else $error("omr_ctx_client_chk %s: response without an outstanding request", NAME);

endmodule
