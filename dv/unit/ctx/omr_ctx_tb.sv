// omr_ctx_tb: unit testbench top of the context cache omr_ctx.
// Configuration: -DCFG_ENCLOSURE or -DCFG_BOOT (omr_ctx_tb_cfg_pkg). Plusargs: +test=NAME (see
// omr_ctx_tb_pkg::create_test), +seed=N (all randomness), and the test's own plusargs.
// Clock period 10 time units. The environment drives at the falling edge and samples four
// units later (ctx_env). The ports' concurrent assertions are in the bound checker
// omr_ctx_port_chk and in the bench's interfaces.
module omr_ctx_tb;
  import omr_ctx_tb_cfg_pkg::*;
  import omr_ctx_tb_pkg::*;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  omr_ctx_misc_if misc_if (.clk(clk));
  omr_ctx_dma_if dma_if (
      .clk(clk),
      .rst(misc_if.rst)
  );
  omr_ctx_client_if seg_if (
      .clk(clk),
      .rst(misc_if.rst)
  );
  omr_ctx_client_if resp_if (
      .clk(clk),
      .rst(misc_if.rst)
  );
  omr_ctx_client_if retx_if (
      .clk(clk),
      .rst(misc_if.rst)
  );
  omr_ctx_client_if cq_if (
      .clk(clk),
      .rst(misc_if.rst)
  );
  omr_ctx_client_if csr_if (
      .clk(clk),
      .rst(misc_if.rst)
  );
  omr_ctx_client_if dbg_if (
      .clk(clk),
      .rst(misc_if.rst)
  );

  // The unit's one response line goes to every client interface.
  logic [`OMR_CTX_LINE_W-1:0] rsp_data;
  assign seg_if.rsp_data  = rsp_data;
  assign resp_if.rsp_data = rsp_data;
  assign retx_if.rsp_data = rsp_data;
  assign cq_if.rsp_data   = rsp_data;
  assign csr_if.rsp_data  = rsp_data;
  assign dbg_if.rsp_data  = rsp_data;

  omr_ctx #(
      .QID_W      (QID_W),
      .CTX_ENTRIES(CTX_ENTRIES),
      .CTX_WAYS   (CTX_WAYS),
      .CTX_ROB    (CTX_ROB),
      .DATA_W     (DATA_W)
  ) u_dut (
      .clk             (clk),
      .rst             (misc_if.rst),
      .m_rsp_data      (rsp_data),
      .s_seg_req_valid (seg_if.req_valid),
      .s_seg_req_ready (seg_if.req_ready),
      .s_seg_req_qid   (seg_if.req_qid),
      .s_seg_req_op    (seg_if.req_op),
      .s_seg_req_tag   (seg_if.req_tag),
      .s_seg_req_wdata (seg_if.req_wdata),
      .s_seg_req_wmask (seg_if.req_wmask),
      .m_seg_rsp_valid (seg_if.rsp_valid),
      .m_seg_rsp_tag   (seg_if.rsp_tag),
      .m_seg_rsp_err   (seg_if.rsp_err),
      .m_seg_rsp_info  (seg_if.rsp_info),
      .s_resp_req_valid(resp_if.req_valid),
      .s_resp_req_ready(resp_if.req_ready),
      .s_resp_req_qid  (resp_if.req_qid),
      .s_resp_req_op   (resp_if.req_op),
      .s_resp_req_tag  (resp_if.req_tag),
      .s_resp_req_wdata(resp_if.req_wdata),
      .s_resp_req_wmask(resp_if.req_wmask),
      .m_resp_rsp_valid(resp_if.rsp_valid),
      .m_resp_rsp_tag  (resp_if.rsp_tag),
      .m_resp_rsp_err  (resp_if.rsp_err),
      .m_resp_rsp_info (resp_if.rsp_info),
      .s_retx_req_valid(retx_if.req_valid),
      .s_retx_req_ready(retx_if.req_ready),
      .s_retx_req_qid  (retx_if.req_qid),
      .s_retx_req_op   (retx_if.req_op),
      .s_retx_req_tag  (retx_if.req_tag),
      .s_retx_req_wdata(retx_if.req_wdata),
      .s_retx_req_wmask(retx_if.req_wmask),
      .m_retx_rsp_valid(retx_if.rsp_valid),
      .m_retx_rsp_tag  (retx_if.rsp_tag),
      .m_retx_rsp_err  (retx_if.rsp_err),
      .m_retx_rsp_info (retx_if.rsp_info),
      .s_cq_req_valid  (cq_if.req_valid),
      .s_cq_req_ready  (cq_if.req_ready),
      .s_cq_req_qid    (cq_if.req_qid),
      .s_cq_req_op     (cq_if.req_op),
      .s_cq_req_tag    (cq_if.req_tag),
      .s_cq_req_wdata  (cq_if.req_wdata),
      .s_cq_req_wmask  (cq_if.req_wmask),
      .m_cq_rsp_valid  (cq_if.rsp_valid),
      .m_cq_rsp_tag    (cq_if.rsp_tag),
      .m_cq_rsp_err    (cq_if.rsp_err),
      .m_cq_rsp_info   (cq_if.rsp_info),
      .s_csr_req_valid (csr_if.req_valid),
      .s_csr_req_ready (csr_if.req_ready),
      .s_csr_req_qid   (csr_if.req_qid),
      .s_csr_req_op    (csr_if.req_op),
      .s_csr_req_tag   (csr_if.req_tag),
      .s_csr_req_wdata (csr_if.req_wdata),
      .s_csr_req_wmask (csr_if.req_wmask),
      .m_csr_rsp_valid (csr_if.rsp_valid),
      .m_csr_rsp_tag   (csr_if.rsp_tag),
      .m_csr_rsp_err   (csr_if.rsp_err),
      .m_csr_rsp_info  (csr_if.rsp_info),
      .s_dbg_req_valid (dbg_if.req_valid),
      .s_dbg_req_ready (dbg_if.req_ready),
      .s_dbg_req_qid   (dbg_if.req_qid),
      .s_dbg_req_op    (dbg_if.req_op),
      .s_dbg_req_tag   (dbg_if.req_tag),
      .s_dbg_req_wdata (dbg_if.req_wdata),
      .s_dbg_req_wmask (dbg_if.req_wmask),
      .m_dbg_rsp_valid (dbg_if.rsp_valid),
      .m_dbg_rsp_tag   (dbg_if.rsp_tag),
      .m_dbg_rsp_err   (dbg_if.rsp_err),
      .m_dbg_rsp_info  (dbg_if.rsp_info),
      .m_dma_rd_valid  (dma_if.rd_valid),
      .m_dma_rd_ready  (dma_if.rd_ready),
      .m_dma_rd_addr   (dma_if.rd_addr),
      .m_dma_rd_len    (dma_if.rd_len),
      .m_dma_rd_tag    (dma_if.rd_tag),
      .s_dma_rd_valid  (dma_if.rdr_valid),
      .s_dma_rd_ready  (dma_if.rdr_ready),
      .s_dma_rd_data   (dma_if.rdr_data),
      .s_dma_rd_tag    (dma_if.rdr_tag),
      .s_dma_rd_last   (dma_if.rdr_last),
      .s_dma_rd_err    (dma_if.rdr_err),
      .m_dma_wr_valid  (dma_if.wr_valid),
      .m_dma_wr_ready  (dma_if.wr_ready),
      .m_dma_wr_addr   (dma_if.wr_addr),
      .m_dma_wr_len    (dma_if.wr_len),
      .m_dma_wr_tag    (dma_if.wr_tag),
      .m_dma_wrd_valid (dma_if.wrd_valid),
      .m_dma_wrd_ready (dma_if.wrd_ready),
      .m_dma_wrd_data  (dma_if.wrd_data),
      .m_dma_wrd_last  (dma_if.wrd_last),
      .s_dma_wrc_valid (dma_if.wrc_valid),
      .s_dma_wrc_tag   (dma_if.wrc_tag),
      .s_dma_wrc_err   (dma_if.wrc_err),
      .cfg_ctx_base    (misc_if.cfg_ctx_base),
      .m_err_valid     (misc_if.err_valid),
      .m_err_qid       (misc_if.err_qid),
      .m_err_code      (misc_if.err_code),
      .ev_pulse        (misc_if.ev_pulse),
      // the broken-queue set is not built in this bench (BRK_N 0): its status is unused
      .brk_cnt         (),
      .brk_ovf         ()
  );

  initial begin
    ctx_env  env;
    ctx_test test;
    string   name;
    int      seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", name)) name = "random";
    env = new(64'(seed));
    env.set_vifs(misc_if, dma_if, seg_if, resp_if, retx_if, cq_if, csr_if, dbg_if);
    test = create_test(name, env);
    if (test == null) begin
      $display("TEST FAILED: unknown test %s", name);
      $fatal(1, "unknown test");
    end
    test.run();
  end
endmodule
