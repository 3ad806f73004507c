// omr_txb_tb_pkg: classes of the TX frame builder unit testbench, one per file, on the
// project's base classes (omr_base_pkg). The configuration's sizes come from the TX frame
// builder chapter (Parameters) and the Unit interfaces chapter (Configuration parameters);
// -DTB_DATA_W=128 selects the boot-25g sizes.
`include "omr_defs.vh"

`ifndef TB_DATA_W
`define TB_DATA_W 512
`endif

package omr_txb_tb_pkg;
  import omr_base_pkg::*;

  localparam int DATA_W = `TB_DATA_W;
  localparam int KEEP_W = DATA_W / 8;
  localparam bit BOOT = (DATA_W == 128);
  localparam int TXBUF_BYTES = BOOT ? 4096 : 32768;
  localparam int MAX_MTU = BOOT ? 1024 : 4096;
  localparam int QID_W = BOOT ? 7 : 15;
  // Default credit split stated in the TX frame builder chapter, Parameters.
  localparam int EXP_REQ_CREDITS = BOOT ? 46 : 384;
  localparam int EXP_RSP_CREDITS = BOOT ? 18 : 128;
  // Frame classes, in priority order.
  localparam int CLS_ACK = 0;
  localparam int CLS_RSP = 1;
  localparam int CLS_REQ = 2;

  typedef virtual omr_txb_tb_if #(
      .DATA_W(DATA_W),
      .QID_W (QID_W)
  ) vif_t;
  typedef virtual omr_txb_tb_pair_if pair_vif_t;

  `include "unit/txb/txb_cfg.svh"
  `include "unit/txb/txb_item.svh"
  `include "unit/txb/txb_crc32.svh"
  `include "unit/txb/txb_frame_model.svh"
  `include "unit/txb/txb_credit.svh"
  `include "unit/txb/txb_scoreboard.svh"
  `include "unit/txb/txb_hd_driver.svh"
  `include "unit/txb/txb_pay_driver.svh"
  `include "unit/txb/txb_cr_mon.svh"
  `include "unit/txb/txb_err_mon.svh"
  `include "unit/txb/txb_mac_mon.svh"
  `include "unit/txb/txb_pair_mon.svh"
  `include "unit/txb/txb_env.svh"
  `include "unit/txb/txb_test.svh"
  `include "unit/txb/txb_pair_hold_test.svh"
endpackage
