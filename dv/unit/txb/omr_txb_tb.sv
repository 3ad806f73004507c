// omr_txb_tb: unit testbench of the TX frame builder omr_txb. The configuration is chosen at
// compile time: -DTB_DATA_W=128 gives the boot-25g sizes (4 KB buffer, MTU 1024, QID_W 7),
// otherwise enclosure-100g (512 bits, 32 KB, MTU 4096, QID_W 15). core_clk runs at 400 MHz
// and mac_clk at 312.5 MHz, their edges never aligned. The test (txb_test) drives random
// header descriptors and payloads of the three classes and checks every frame on the MAC port
// against the independent frame model of the package omr_txb_tb_pkg. +mode=pair_hold runs the
// directed test of the request class's descriptor table (txb_pair_hold_test) instead; the
// table's ports are observed through hierarchical references (omr_txb_tb_pair_if).
`include "omr_defs.vh"

module omr_txb_tb;
  import omr_txb_tb_pkg::*;

  logic clk = 1'b0;
  logic mac_clk = 1'b0;
  always #1.25 clk = ~clk;
  initial begin
    #0.7;
    forever #1.6 mac_clk = ~mac_clk;
  end

  omr_clk_if core_if (.clk(clk));
  omr_clk_if mac_if (.clk(mac_clk));

  omr_txb_tb_if #(
      .DATA_W(DATA_W),
      .QID_W (QID_W)
  ) tif (
      .clk    (clk),
      .mac_clk(mac_clk)
  );

  // ACKs have no payload port and take no credit: tie the unused array elements.
  assign tif.pay_ready[0] = 1'b0;
  assign tif.cr_valid[0]  = 1'b0;
  assign tif.cr_amt[0]    = '0;

  // Frame handles (port plumbing): a header of a payload class is passed on only with a free
  // handle from the builder, which it takes; the header driver records the handle it took
  // (hd_hdl) and the payload driver sends each frame's beats with that handle (pay_hdl), in any
  // order across queues.
  assign tif.hd_hdl[0]    = '0;
  logic [           1:0] hdl_valid;
  logic [           1:0] hdl_ready;
  logic [`OMR_TXH_W-1:0] hdl_free      [2];
  logic [           1:0] dut_hd_valid;
  logic [           1:0] dut_hd_ready;
  logic [           1:0] dut_pay_valid;
  logic [           1:0] dut_pay_ready;

  for (genvar k = 0; k < 2; k++) begin : g_hdl
    // index k: 0 request class, 1 response class
    localparam int C = (k == 0) ? CLS_REQ : CLS_RSP;
    wire hd_go = tif.hd_valid[C] && dut_hd_ready[k] && hdl_valid[k];
    assign dut_hd_valid[k]  = tif.hd_valid[C] && hdl_valid[k];
    assign tif.hd_ready[C]  = dut_hd_ready[k] && hdl_valid[k];
    assign tif.hd_hdl[C]    = hdl_free[k];
    assign hdl_ready[k]     = hd_go;
    assign dut_pay_valid[k] = tif.pay_valid[C];
    assign tif.pay_ready[C] = dut_pay_ready[k];
  end

  omr_txb #(
      .DATA_W     (DATA_W),
      .TXBUF_BYTES(TXBUF_BYTES),
      .MAX_MTU    (MAX_MTU),
      .QID_W      (QID_W)
  ) u_dut (
      .clk              (clk),
      .rst              (tif.rst),
      .s_reqhd_valid    (dut_hd_valid[0]),
      .s_reqhd_ready    (dut_hd_ready[0]),
      .s_reqhd_desc     (tif.hd_desc[CLS_REQ]),
      .s_reqhd_hdl      (hdl_free[0]),
      .s_greq_data_valid(dut_pay_valid[0]),
      .s_greq_data_ready(dut_pay_ready[0]),
      .s_greq_data_hdl  (tif.pay_hdl[CLS_REQ]),
      .s_greq_nxt_valid (tif.pay_nxt_valid[CLS_REQ]),
      .s_greq_nxt_hdl   (tif.pay_nxt_hdl[CLS_REQ]),
      .s_greq_data_data (tif.pay_data[CLS_REQ]),
      .s_greq_data_keep (tif.pay_keep[CLS_REQ]),
      .s_greq_data_last (tif.pay_last[CLS_REQ]),
      .s_greq_data_err  (tif.pay_err[CLS_REQ]),
      .s_rsphd_valid    (dut_hd_valid[1]),
      .s_rsphd_ready    (dut_hd_ready[1]),
      .s_rsphd_desc     (tif.hd_desc[CLS_RSP]),
      .s_rsphd_hdl      (hdl_free[1]),
      .s_grsp_data_valid(dut_pay_valid[1]),
      .s_grsp_data_ready(dut_pay_ready[1]),
      .s_grsp_data_hdl  (tif.pay_hdl[CLS_RSP]),
      .s_grsp_nxt_valid (tif.pay_nxt_valid[CLS_RSP]),
      .s_grsp_nxt_hdl   (tif.pay_nxt_hdl[CLS_RSP]),
      .s_grsp_data_data (tif.pay_data[CLS_RSP]),
      .s_grsp_data_keep (tif.pay_keep[CLS_RSP]),
      .s_grsp_data_last (tif.pay_last[CLS_RSP]),
      .s_grsp_data_err  (tif.pay_err[CLS_RSP]),
      .s_ackhd_valid    (tif.hd_valid[CLS_ACK]),
      .s_ackhd_ready    (tif.hd_ready[CLS_ACK]),
      .s_ackhd_desc     (tif.hd_desc[CLS_ACK]),
      .m_reqcr_valid    (tif.cr_valid[CLS_REQ]),
      .m_reqcr_amt      (tif.cr_amt[CLS_REQ]),
      .m_rspcr_valid    (tif.cr_valid[CLS_RSP]),
      .m_rspcr_amt      (tif.cr_amt[CLS_RSP]),
      .reqcr_init       (tif.reqcr_init),
      .rspcr_init       (tif.rspcr_init),
      .m_reqhdl_valid   (hdl_valid[0]),
      .m_reqhdl_ready   (hdl_ready[0]),
      .m_reqhdl_hdl     (hdl_free[0]),
      .m_rsphdl_valid   (hdl_valid[1]),
      .m_rsphdl_ready   (hdl_ready[1]),
      .m_rsphdl_hdl     (hdl_free[1]),
      .m_reqin_done     (),
      .m_reqin_hdl      (),
      .m_err_valid      (tif.err_valid),
      .m_err_ready      (tif.err_ready),
      .m_err_qid        (tif.err_qid),
      .m_err_code       (tif.err_code),
      .cfg_local_mac    (tif.cfg_local_mac),
      .cfg_local_ip     (tif.cfg_local_ip),
      .cfg_udp_port     (tif.cfg_udp_port),
      .cfg_ttl          (tif.cfg_ttl),
      .ev_pulse         (tif.ev_pulse),
      .m_trc_valid      (),
      .m_trc_desc       (),
      .mac_clk          (mac_clk),
      .mac_rst          (tif.mac_rst),
      .m_axis_tx_tdata  (tif.tdata),
      .m_axis_tx_tkeep  (tif.tkeep),
      .m_axis_tx_tlast  (tif.tlast),
      .m_axis_tx_tuser  (tif.tuser),
      .m_axis_tx_tvalid (tif.tvalid),
      .m_axis_tx_tready (tif.tready)
  );

  // The request class's descriptor table (omr_txb_pair), observed only.
  omr_txb_tb_pair_if pif (.clk(clk));
  assign pif.rst          = u_dut.u_ing_req.g_pair.u_pair.rst;
  assign pif.s_valid      = u_dut.u_ing_req.g_pair.u_pair.s_valid;
  assign pif.s_desc       = u_dut.u_ing_req.g_pair.u_pair.s_desc;
  assign pif.s_ip_csum    = u_dut.u_ing_req.g_pair.u_pair.s_ip_csum;
  assign pif.s_udp_sum    = u_dut.u_ing_req.g_pair.u_pair.s_udp_sum;
  assign pif.s_hdl        = `OMR_TXH_W'(u_dut.u_ing_req.g_pair.u_pair.s_hdl);
  assign pif.s_data_valid = u_dut.u_ing_req.g_pair.u_pair.s_data_valid;
  assign pif.s_data_hdl   = `OMR_TXH_W'(u_dut.u_ing_req.g_pair.u_pair.s_data_hdl);
  assign pif.s_next_valid = u_dut.u_ing_req.g_pair.u_pair.s_next_valid;
  assign pif.s_next_hdl   = `OMR_TXH_W'(u_dut.u_ing_req.g_pair.u_pair.s_next_hdl);
  assign pif.m_valid      = u_dut.u_ing_req.g_pair.u_pair.m_valid;
  assign pif.m_ready      = u_dut.u_ing_req.g_pair.u_pair.m_ready;
  assign pif.m_desc       = u_dut.u_ing_req.g_pair.u_pair.m_desc;
  assign pif.m_ip_csum    = u_dut.u_ing_req.g_pair.u_pair.m_ip_csum;
  assign pif.m_udp_sum    = u_dut.u_ing_req.g_pair.u_pair.m_udp_sum;
  assign pif.m_hdl        = `OMR_TXH_W'(u_dut.u_ing_req.g_pair.u_pair.m_hdl);

  initial begin
    txb_env  env;
    txb_test test;
    string   mode;
    tif.rst     = 1'b1;
    tif.mac_rst = 1'b1;
    env         = new("txb_env", tif, pif, core_if, mac_if);
    if (!$value$plusargs("mode=%s", mode)) mode = "phases";
    if (mode == "pair_hold") begin
      txb_pair_hold_test ph;
      ph   = new("txb_pair_hold_test", env);
      test = ph;
    end else if (mode == "phases") begin
      test = new("txb_test", env);
    end else begin
      omr_base_pkg::omr_report::fatal("omr_txb_tb", {
                                      "unknown +mode=", mode, " (phases or pair_hold)"});
    end
    test.run();
  end
endmodule
