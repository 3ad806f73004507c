// omr_txb_tb_if: every port of omr_txb, seen from the unit testbench. The three frame classes
// are indexed by priority: 0 ACK (header only), 1 read response, 2 request. Index 0 of the
// payload and credit arrays is unused (ACKs carry no payload and take no credit). The core
// side runs on clk, the AXI4-Stream TX port on mac_clk.
interface omr_txb_tb_if #(
    parameter int DATA_W = 512,
    parameter int QID_W  = 15
) (
    input logic clk,
    input logic mac_clk
);
  logic                  rst;
  logic                  mac_rst;
  // Header descriptors, per class
  logic                  hd_valid      [3];
  logic                  hd_ready      [3];
  logic [ `OMR_HD_W-1:0] hd_desc       [3];
  logic [`OMR_TXH_W-1:0] hd_hdl        [3];  // the frame handle the descriptor takes
  // Payload streams, per class (1 response, 2 request)
  logic                  pay_valid     [3];
  logic                  pay_ready     [3];
  logic [    DATA_W-1:0] pay_data      [3];
  logic [  DATA_W/8-1:0] pay_keep      [3];
  logic                  pay_last      [3];
  logic                  pay_err       [3];
  logic [`OMR_TXH_W-1:0] pay_hdl       [3];  // the frame handle of the beat
  logic                  pay_nxt_valid [3];  // beat announced: the payload head of the next cycle
  logic [`OMR_TXH_W-1:0] pay_nxt_hdl   [3];  // its frame handle
  // Credit returns, per class (1 response, 2 request)
  logic                  cr_valid      [3];
  logic [           9:0] cr_amt        [3];
  logic [           9:0] reqcr_init;
  logic [           9:0] rspcr_init;
  // Error reports
  logic                  err_valid;
  logic                  err_ready;
  logic [     QID_W-1:0] err_qid;
  logic [`OMR_ERR_W-1:0] err_code;
  // Configuration
  logic [          47:0] cfg_local_mac;
  logic [          31:0] cfg_local_ip;
  logic [          15:0] cfg_udp_port;
  logic [           7:0] cfg_ttl;
  logic [ `OMR_EV_W-1:0] ev_pulse;
  // MAC side (mac_clk)
  logic [    DATA_W-1:0] tdata;
  logic [  DATA_W/8-1:0] tkeep;
  logic                  tlast;
  logic                  tuser;
  logic                  tvalid;
  logic                  tready;
endinterface
