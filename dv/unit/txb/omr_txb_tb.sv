// omr_txb_tb: unit testbench of the TX frame builder omr_txb. The configuration is chosen at
// compile time: -DTB_DATA_W=128 gives the boot-25g sizes (4 KB buffer, MTU 1024, QID_W 7),
// otherwise enclosure-100g (512 bits, 32 KB, MTU 4096, QID_W 15). core_clk runs at 400 MHz
// and mac_clk at 312.5 MHz, their edges never aligned. The test (txb_test) drives random
// header descriptors and payloads of the three classes and checks every frame on the MAC port
// against the independent frame model of the package omr_txb_tb_pkg.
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

  omr_txb #(
      .DATA_W     (DATA_W),
      .TXBUF_BYTES(TXBUF_BYTES),
      .MAX_MTU    (MAX_MTU),
      .QID_W      (QID_W)
  ) u_dut (
      .clk              (clk),
      .rst              (tif.rst),
      .s_reqhd_valid    (tif.hd_valid[CLS_REQ]),
      .s_reqhd_ready    (tif.hd_ready[CLS_REQ]),
      .s_reqhd_desc     (tif.hd_desc[CLS_REQ]),
      .s_greq_data_valid(tif.pay_valid[CLS_REQ]),
      .s_greq_data_ready(tif.pay_ready[CLS_REQ]),
      .s_greq_data_data (tif.pay_data[CLS_REQ]),
      .s_greq_data_keep (tif.pay_keep[CLS_REQ]),
      .s_greq_data_last (tif.pay_last[CLS_REQ]),
      .s_greq_data_err  (tif.pay_err[CLS_REQ]),
      .s_rsphd_valid    (tif.hd_valid[CLS_RSP]),
      .s_rsphd_ready    (tif.hd_ready[CLS_RSP]),
      .s_rsphd_desc     (tif.hd_desc[CLS_RSP]),
      .s_grsp_data_valid(tif.pay_valid[CLS_RSP]),
      .s_grsp_data_ready(tif.pay_ready[CLS_RSP]),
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
      .m_reqin_done     (),
      .m_err_valid      (tif.err_valid),
      .m_err_ready      (tif.err_ready),
      .m_err_qid        (tif.err_qid),
      .m_err_code       (tif.err_code),
      .cfg_local_mac    (tif.cfg_local_mac),
      .cfg_local_ip     (tif.cfg_local_ip),
      .cfg_udp_port     (tif.cfg_udp_port),
      .cfg_ttl          (tif.cfg_ttl),
      .ev_pulse         (tif.ev_pulse),
      .mac_clk          (mac_clk),
      .mac_rst          (tif.mac_rst),
      .m_axis_tx_tdata  (tif.tdata),
      .m_axis_tx_tkeep  (tif.tkeep),
      .m_axis_tx_tlast  (tif.tlast),
      .m_axis_tx_tuser  (tif.tuser),
      .m_axis_tx_tvalid (tif.tvalid),
      .m_axis_tx_tready (tif.tready)
  );

  initial begin
    txb_env  env;
    txb_test test;
    tif.rst     = 1'b1;
    tif.mac_rst = 1'b1;
    env         = new("txb_env", tif, core_if, mac_if);
    test        = new("txb_test", env);
    test.run();
  end
endmodule
