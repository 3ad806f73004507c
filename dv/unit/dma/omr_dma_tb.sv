// omr_dma_tb: unit testbench top of the DMA engine omr_dma.
// Configuration: -DCFG_ENCLOSURE or -DCFG_BOOT (omr_dma_tb_cfg_pkg). Plusargs: +test=NAME (see
// omr_dma_tb_pkg::create_test), +seed=N (all randomness) and the tests' own plusargs.
// Clock period 10 time units. The environment drives the engine's inputs at the falling edge
// and samples the transfers four units later, one unit before the rising edge (dma_env).
// Concurrent assertions: the bench's AXI checker omr_dma_tb_axi_chk, one omr_dma_tb_hold_chk
// per client channel that the engine drives, and the bound checkers of rtl/dma and of the
// common cells (file list).
module omr_dma_tb;
  import omr_dma_tb_cfg_pkg::*;
  import omr_dma_tb_pkg::*;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  omr_dma_misc_if misc_if (.clk(clk));
  omr_dma_axi_if axi_if (.clk(clk));
  omr_dma_rxb_if rxb_if (.clk(clk));
  omr_dma_rd_if desc_if (.clk(clk));
  omr_dma_rd_if ctx_if (.clk(clk));
  omr_dma_rd_if ktu_if (.clk(clk));
  omr_dma_gat_if greq_if (.clk(clk));
  omr_dma_gat_if grsp_if (.clk(clk));
  omr_dma_wr_if ctxwr_if (.clk(clk));
  omr_dma_wr_if cplwr_if (.clk(clk));
  omr_dma_sc_if scr_if (.clk(clk));
  omr_dma_sc_if sct_if (.clk(clk));

  // Acknowledge of held responder scatter errors, as the completion unit gives it when the
  // error report arrives: one acknowledge per failing responder scatter completion, one every
  // eighth cycle while some are unacknowledged (the report's way through the responder).
  logic       scat_err_ack;
  logic [5:0] scat_err_pend;
  logic [2:0] scat_err_wait;
  always_ff @(posedge clk) begin
    if (misc_if.rst) begin
      scat_err_pend <= '0;
      scat_err_wait <= '0;
    end else begin
      scat_err_pend <= scat_err_pend + 6'(scr_if.cpl_valid && scr_if.cpl_err) - 6'(scat_err_ack);
      scat_err_wait <= (scat_err_pend != '0) ? scat_err_wait + 3'd1 : 3'd0;
    end
  end
  assign scat_err_ack = (scat_err_pend != '0) && (scat_err_wait == 3'd7);

  // Frame handles on the gather streams: a packet count per stream (the engine returns the
  // handle on the packet's payload beats; omr_dma_hdl_chk checks it).
  logic [`OMR_TXH_W-1:0] greq_hdl;
  logic [`OMR_TXH_W-1:0] grsp_hdl;
  always_ff @(posedge clk) begin
    if (misc_if.rst) begin
      greq_hdl <= '0;
      grsp_hdl <= '0;
    end else begin
      if (greq_if.frag_valid && greq_if.frag_ready && greq_if.frag_last)
        greq_hdl <= greq_hdl + 1'b1;
      if (grsp_if.frag_valid && grsp_if.frag_ready && grsp_if.frag_last)
        grsp_hdl <= grsp_hdl + 1'b1;
    end
  end

  omr_dma #(
      .DATA_W     (DATA_W),
      .AXI_ID_W   (AXI_ID_W),
      .AXI_RD_OUT (AXI_RD_OUT),
      .AXI_WR_OUT (AXI_WR_OUT),
      .ROB_BYTES  (ROB_BYTES),
      .RXBUF_BYTES(RXBUF_BYTES)
  ) u_dut (
      .clk              (clk),
      .rst              (misc_if.rst),
      .s_desc_rd_valid  (desc_if.req_valid),
      .s_desc_rd_ready  (desc_if.req_ready),
      .s_desc_rd_addr   (desc_if.req_addr),
      .s_desc_rd_len    (desc_if.req_len),
      .s_desc_rd_tag    (desc_if.req_tag),
      .m_desc_rdr_valid (desc_if.rsp_valid),
      .m_desc_rdr_ready (desc_if.rsp_ready),
      .m_desc_rdr_data  (desc_if.rsp_data),
      .m_desc_rdr_tag   (desc_if.rsp_tag),
      .m_desc_rdr_last  (desc_if.rsp_last),
      .m_desc_rdr_err   (desc_if.rsp_err),
      .s_ctx_rd_valid   (ctx_if.req_valid),
      .s_ctx_rd_ready   (ctx_if.req_ready),
      .s_ctx_rd_addr    (ctx_if.req_addr),
      .s_ctx_rd_len     (ctx_if.req_len),
      .s_ctx_rd_tag     (ctx_if.req_tag),
      .m_ctx_rdr_valid  (ctx_if.rsp_valid),
      .m_ctx_rdr_ready  (ctx_if.rsp_ready),
      .m_ctx_rdr_data   (ctx_if.rsp_data),
      .m_ctx_rdr_tag    (ctx_if.rsp_tag),
      .m_ctx_rdr_last   (ctx_if.rsp_last),
      .m_ctx_rdr_err    (ctx_if.rsp_err),
      .s_ctx_wr_valid   (ctxwr_if.req_valid),
      .s_ctx_wr_ready   (ctxwr_if.req_ready),
      .s_ctx_wr_addr    (ctxwr_if.req_addr),
      .s_ctx_wr_len     (ctxwr_if.req_len),
      .s_ctx_wr_tag     (ctxwr_if.req_tag),
      .s_ctx_wrd_valid  (ctxwr_if.wd_valid),
      .s_ctx_wrd_ready  (ctxwr_if.wd_ready),
      .s_ctx_wrd_data   (ctxwr_if.wd_data),
      .s_ctx_wrd_last   (ctxwr_if.wd_last),
      .m_ctx_wrc_valid  (ctxwr_if.cpl_valid),
      .m_ctx_wrc_tag    (ctxwr_if.cpl_tag),
      .m_ctx_wrc_err    (ctxwr_if.cpl_err),
      .s_ktu_rd_valid   (ktu_if.req_valid),
      .s_ktu_rd_ready   (ktu_if.req_ready),
      .s_ktu_rd_addr    (ktu_if.req_addr),
      .s_ktu_rd_len     (ktu_if.req_len),
      .s_ktu_rd_tag     (ktu_if.req_tag),
      .m_ktu_rdr_valid  (ktu_if.rsp_valid),
      .m_ktu_rdr_ready  (ktu_if.rsp_ready),
      .m_ktu_rdr_data   (ktu_if.rsp_data),
      .m_ktu_rdr_tag    (ktu_if.rsp_tag),
      .m_ktu_rdr_last   (ktu_if.rsp_last),
      .m_ktu_rdr_err    (ktu_if.rsp_err),
      .s_greq_valid     (greq_if.frag_valid),
      .s_greq_ready     (greq_if.frag_ready),
      .s_greq_addr      (greq_if.frag_addr),
      .s_greq_len       (greq_if.frag_len),
      .s_greq_first     (greq_if.frag_first),
      .s_greq_last      (greq_if.frag_last),
      .s_greq_err       (greq_if.frag_err),
      .s_greq_hdl       (greq_hdl),
      .m_greq_data_valid(greq_if.data_valid),
      .m_greq_data_ready(greq_if.data_ready),
      .m_greq_data_data (greq_if.data_data),
      .m_greq_data_keep (greq_if.data_keep),
      .m_greq_data_last (greq_if.data_last),
      .m_greq_data_err  (greq_if.data_err),
      .m_greq_data_hdl  (),
      .m_greq_nxt_valid (),
      .m_greq_nxt_hdl   (),
      .s_grsp_valid     (grsp_if.frag_valid),
      .s_grsp_ready     (grsp_if.frag_ready),
      .s_grsp_addr      (grsp_if.frag_addr),
      .s_grsp_len       (grsp_if.frag_len),
      .s_grsp_first     (grsp_if.frag_first),
      .s_grsp_last      (grsp_if.frag_last),
      .s_grsp_err       (grsp_if.frag_err),
      .s_grsp_hdl       (grsp_hdl),
      .m_grsp_data_valid(grsp_if.data_valid),
      .m_grsp_data_ready(grsp_if.data_ready),
      .m_grsp_data_data (grsp_if.data_data),
      .m_grsp_data_keep (grsp_if.data_keep),
      .m_grsp_data_last (grsp_if.data_last),
      .m_grsp_data_err  (grsp_if.data_err),
      .m_grsp_data_hdl  (),
      .m_grsp_nxt_valid (),
      .m_grsp_nxt_hdl   (),
      .s_scr_valid      (scr_if.valid),
      .s_scr_ready      (scr_if.ready),
      .s_scr_addr       (scr_if.addr),
      .s_scr_len        (scr_if.len),
      .s_scr_handle     (scr_if.handle),
      .s_scr_off        (scr_if.off),
      .s_scr_free       (scr_if.free),
      .s_scr_tag        (scr_if.tag),
      .m_scr_seq        (scr_if.seq),
      .m_scr_cpl_valid  (scr_if.cpl_valid),
      .m_scr_cpl_tag    (scr_if.cpl_tag),
      .m_scr_cpl_err    (scr_if.cpl_err),
      .s_sct_valid      (sct_if.valid),
      .s_sct_ready      (sct_if.ready),
      .s_sct_addr       (sct_if.addr),
      .s_sct_len        (sct_if.len),
      .s_sct_handle     (sct_if.handle),
      .s_sct_off        (sct_if.off),
      .s_sct_free       (sct_if.free),
      .s_sct_tag        (sct_if.tag),
      .m_sct_seq        (sct_if.seq),
      .m_sct_cpl_valid  (sct_if.cpl_valid),
      .m_sct_cpl_tag    (sct_if.cpl_tag),
      .m_sct_cpl_err    (sct_if.cpl_err),
      .m_scat_retire    (misc_if.scat_retire),
      .scat_err_ack     (scat_err_ack),
      .s_cpl_wr_valid   (cplwr_if.req_valid),
      .s_cpl_wr_ready   (cplwr_if.req_ready),
      .s_cpl_wr_addr    (cplwr_if.req_addr),
      .s_cpl_wr_len     (cplwr_if.req_len),
      .s_cpl_wr_tag     (cplwr_if.req_tag),
      .s_cpl_wrd_valid  (cplwr_if.wd_valid),
      .s_cpl_wrd_ready  (cplwr_if.wd_ready),
      .s_cpl_wrd_data   (cplwr_if.wd_data),
      .s_cpl_wrd_last   (cplwr_if.wd_last),
      .m_cpl_wrc_valid  (cplwr_if.cpl_valid),
      .m_cpl_wrc_tag    (cplwr_if.cpl_tag),
      .m_cpl_wrc_err    (cplwr_if.cpl_err),
      .m_rxb_rd_valid   (rxb_if.rd_valid),
      .m_rxb_rd_ready   (rxb_if.rd_ready),
      .m_rxb_rd_handle  (rxb_if.rd_handle),
      .m_rxb_rd_off     (rxb_if.rd_off),
      .s_rxb_rd_valid   (rxb_if.d_valid),
      .s_rxb_rd_data    (rxb_if.d_data),
      .m_rxb_free_valid (rxb_if.free_valid),
      .m_rxb_free_handle(rxb_if.free_handle),
      .m_axi_awid       (axi_if.awid),
      .m_axi_awaddr     (axi_if.awaddr),
      .m_axi_awlen      (axi_if.awlen),
      .m_axi_awsize     (axi_if.awsize),
      .m_axi_awburst    (axi_if.awburst),
      .m_axi_awcache    (axi_if.awcache),
      .m_axi_awprot     (axi_if.awprot),
      .m_axi_awvalid    (axi_if.awvalid),
      .m_axi_awready    (axi_if.awready),
      .m_axi_wdata      (axi_if.wdata),
      .m_axi_wstrb      (axi_if.wstrb),
      .m_axi_wlast      (axi_if.wlast),
      .m_axi_wvalid     (axi_if.wvalid),
      .m_axi_wready     (axi_if.wready),
      .m_axi_bid        (axi_if.bid),
      .m_axi_bresp      (axi_if.bresp),
      .m_axi_bvalid     (axi_if.bvalid),
      .m_axi_bready     (axi_if.bready),
      .m_axi_arid       (axi_if.arid),
      .m_axi_araddr     (axi_if.araddr),
      .m_axi_arlen      (axi_if.arlen),
      .m_axi_arsize     (axi_if.arsize),
      .m_axi_arburst    (axi_if.arburst),
      .m_axi_arcache    (axi_if.arcache),
      .m_axi_arprot     (axi_if.arprot),
      .m_axi_arvalid    (axi_if.arvalid),
      .m_axi_arready    (axi_if.arready),
      .m_axi_rid        (axi_if.rid),
      .m_axi_rdata      (axi_if.rdata),
      .m_axi_rresp      (axi_if.rresp),
      .m_axi_rlast      (axi_if.rlast),
      .m_axi_rvalid     (axi_if.rvalid),
      .m_axi_rready     (axi_if.rready),
      .cfg_weight       (misc_if.cfg_weight),
      .ev_pulse         (misc_if.ev_pulse),
      .rd_outstanding   (misc_if.rd_outstanding),
      .wr_outstanding   (misc_if.wr_outstanding)
  );

  omr_dma_tb_axi_chk u_axi_chk (
      .clk    (clk),
      .rst    (misc_if.rst),
      .awid   (axi_if.awid),
      .awaddr (axi_if.awaddr),
      .awlen  (axi_if.awlen),
      .awsize (axi_if.awsize),
      .awburst(axi_if.awburst),
      .awcache(axi_if.awcache),
      .awprot (axi_if.awprot),
      .awvalid(axi_if.awvalid),
      .awready(axi_if.awready),
      .wdata  (axi_if.wdata),
      .wstrb  (axi_if.wstrb),
      .wlast  (axi_if.wlast),
      .wvalid (axi_if.wvalid),
      .wready (axi_if.wready),
      .bid    (axi_if.bid),
      .bresp  (axi_if.bresp),
      .bvalid (axi_if.bvalid),
      .bready (axi_if.bready),
      .arid   (axi_if.arid),
      .araddr (axi_if.araddr),
      .arlen  (axi_if.arlen),
      .arsize (axi_if.arsize),
      .arburst(axi_if.arburst),
      .arcache(axi_if.arcache),
      .arprot (axi_if.arprot),
      .arvalid(axi_if.arvalid),
      .arready(axi_if.arready),
      .rid    (axi_if.rid),
      .rdata  (axi_if.rdata),
      .rresp  (axi_if.rresp),
      .rlast  (axi_if.rlast),
      .rvalid (axi_if.rvalid),
      .rready (axi_if.rready)
  );

  // Channels the engine drives that have a ready: read responses, gather payload, RX reads.
  omr_dma_tb_hold_chk #(
      .WIDTH(DATA_W + TAG_W + 2),
      .NAME ("desc read response")
  ) u_hold_desc (
      .clk    (clk),
      .rst    (misc_if.rst),
      .valid  (desc_if.rsp_valid),
      .ready  (desc_if.rsp_ready),
      .payload({desc_if.rsp_data, desc_if.rsp_tag, desc_if.rsp_last, desc_if.rsp_err})
  );
  omr_dma_tb_hold_chk #(
      .WIDTH(DATA_W + TAG_W + 2),
      .NAME ("ctx read response")
  ) u_hold_ctx (
      .clk    (clk),
      .rst    (misc_if.rst),
      .valid  (ctx_if.rsp_valid),
      .ready  (ctx_if.rsp_ready),
      .payload({ctx_if.rsp_data, ctx_if.rsp_tag, ctx_if.rsp_last, ctx_if.rsp_err})
  );
  omr_dma_tb_hold_chk #(
      .WIDTH(DATA_W + TAG_W + 2),
      .NAME ("ktu read response")
  ) u_hold_ktu (
      .clk    (clk),
      .rst    (misc_if.rst),
      .valid  (ktu_if.rsp_valid),
      .ready  (ktu_if.rsp_ready),
      .payload({ktu_if.rsp_data, ktu_if.rsp_tag, ktu_if.rsp_last, ktu_if.rsp_err})
  );
  omr_dma_tb_hold_chk #(
      .WIDTH(DATA_W + KEEP_W + 2),
      .NAME ("greq payload")
  ) u_hold_greq (
      .clk    (clk),
      .rst    (misc_if.rst),
      .valid  (greq_if.data_valid),
      .ready  (greq_if.data_ready),
      .payload({greq_if.data_data, greq_if.data_keep, greq_if.data_last, greq_if.data_err})
  );
  omr_dma_tb_hold_chk #(
      .WIDTH(DATA_W + KEEP_W + 2),
      .NAME ("grsp payload")
  ) u_hold_grsp (
      .clk    (clk),
      .rst    (misc_if.rst),
      .valid  (grsp_if.data_valid),
      .ready  (grsp_if.data_ready),
      .payload({grsp_if.data_data, grsp_if.data_keep, grsp_if.data_last, grsp_if.data_err})
  );
  omr_dma_tb_hold_chk #(
      .WIDTH(RXH_W + LEN_W),
      .NAME ("RX buffer read")
  ) u_hold_rxb (
      .clk    (clk),
      .rst    (misc_if.rst),
      .valid  (rxb_if.rd_valid),
      .ready  (rxb_if.rd_ready),
      .payload({rxb_if.rd_handle, rxb_if.rd_off})
  );

  initial begin
    dma_env  env;
    dma_test test;
    string   name;
    if (!$value$plusargs("test=%s", name)) name = "random";
    env = new();
    env.set_vifs(misc_if, axi_if, rxb_if, desc_if, ctx_if, ktu_if, greq_if, grsp_if, ctxwr_if,
                 cplwr_if, scr_if, sct_if);
    test = create_test(name, env);
    if (test == null) begin
      $display("TEST FAILED: unknown test %s", name);
      $fatal(1, "unknown test");
    end
    test.run();
  end
endmodule
