// omr_ctx_misc_if: reset, configuration, error report and event outputs of omr_ctx.
interface omr_ctx_misc_if (
    input logic clk
);
  import omr_ctx_tb_cfg_pkg::*;

  logic                  rst;
  logic [    ADDR_W-1:0] cfg_ctx_base;
  logic                  err_valid;
  logic [     QID_W-1:0] err_qid;
  logic [ERR_CODE_W-1:0] err_code;
  logic [      EV_W-1:0] ev_pulse;

endinterface
