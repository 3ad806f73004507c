// omr_ctx_client_if: one client port of omr_ctx (request with valid/ready, response without
// ready) as the bench drives and samples it. The assertions here check the bench's own side:
// a request is held with a stable payload until it is accepted, and a client presents a request
// only while it has reserved space for its response (outstanding plus the presented request
// within its credit). The DUT's side is checked by the bound checker omr_ctx_port_chk.
interface omr_ctx_client_if (
    input logic clk,
    input logic rst
);
  import omr_ctx_tb_cfg_pkg::*;

  logic              req_valid;
  logic              req_ready;
  logic [ QID_W-1:0] req_qid;
  logic [  OP_W-1:0] req_op;
  logic [ TAG_W-1:0] req_tag;
  logic [LINE_W-1:0] req_wdata;
  logic [MASK_W-1:0] req_wmask;
  logic              rsp_valid;
  logic [ TAG_W-1:0] rsp_tag;
  logic [LINE_W-1:0] rsp_data;
  logic              rsp_err;
  logic [INFO_W-1:0] rsp_info;

  // Response space the client reserved; set by the client agent.
  int                credit = 1;
  // Accepted requests without a response, counted at each clock edge.
  int                outstanding = 0;

  always @(posedge clk) begin
    if (rst) begin
      outstanding <= 0;
    end else begin
      outstanding <= outstanding + ((req_valid && req_ready) ? 1 : 0) - (rsp_valid ? 1 : 0);
    end
  end

  a_req_hold :
  assert property (@(posedge clk) disable iff (rst) req_valid && !req_ready |=> req_valid)
  else $error("client_if: request valid dropped before it was accepted");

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
  else $error("client_if: request payload changed before it was accepted");

  a_req_credit :
  assert property (@(posedge clk) disable iff (rst) req_valid |-> outstanding < credit)
  else $error("client_if: request presented without reserved response space");

endinterface
