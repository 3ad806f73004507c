// omr_ctx_port_chk: bound checker of the omr_ctx ports (specification, Unit interfaces,
// Conventions, Context cache and DMA client ports).
// Client ports: one omr_ctx_client_chk each (handshake, no response beyond the requests
// accepted). DMA read and write requests and write data: valid held and payload stable until
// ready, length 128, every write carries exactly ceil(128/KEEP_W) data beats with last on the
// final one, write data follows an accepted write request. Error report: only the two context
// codes. Valid and ready outputs are never unknown outside reset.
`include "omr_defs.vh"

module omr_ctx_port_chk #(
    parameter int QID_W  = 15,
    parameter int DATA_W = 512
) (
    input logic              clk,
    input logic              rst,
    input logic              s_seg_req_valid,
    input logic              s_seg_req_ready,
    input logic [ QID_W-1:0] s_seg_req_qid,
    input logic [       2:0] s_seg_req_op,
    input logic [       7:0] s_seg_req_tag,
    input logic [    1023:0] s_seg_req_wdata,
    input logic [     127:0] s_seg_req_wmask,
    input logic              m_seg_rsp_valid,
    input logic [       7:0] m_seg_rsp_tag,
    input logic              m_seg_rsp_err,
    input logic              s_resp_req_valid,
    input logic              s_resp_req_ready,
    input logic [ QID_W-1:0] s_resp_req_qid,
    input logic [       2:0] s_resp_req_op,
    input logic [       7:0] s_resp_req_tag,
    input logic [    1023:0] s_resp_req_wdata,
    input logic [     127:0] s_resp_req_wmask,
    input logic              m_resp_rsp_valid,
    input logic [       7:0] m_resp_rsp_tag,
    input logic              m_resp_rsp_err,
    input logic              s_retx_req_valid,
    input logic              s_retx_req_ready,
    input logic [ QID_W-1:0] s_retx_req_qid,
    input logic [       2:0] s_retx_req_op,
    input logic [       7:0] s_retx_req_tag,
    input logic [    1023:0] s_retx_req_wdata,
    input logic [     127:0] s_retx_req_wmask,
    input logic              m_retx_rsp_valid,
    input logic [       7:0] m_retx_rsp_tag,
    input logic              m_retx_rsp_err,
    input logic              s_cq_req_valid,
    input logic              s_cq_req_ready,
    input logic [ QID_W-1:0] s_cq_req_qid,
    input logic [       2:0] s_cq_req_op,
    input logic [       7:0] s_cq_req_tag,
    input logic [    1023:0] s_cq_req_wdata,
    input logic [     127:0] s_cq_req_wmask,
    input logic              m_cq_rsp_valid,
    input logic [       7:0] m_cq_rsp_tag,
    input logic              m_cq_rsp_err,
    input logic              s_csr_req_valid,
    input logic              s_csr_req_ready,
    input logic [ QID_W-1:0] s_csr_req_qid,
    input logic [       2:0] s_csr_req_op,
    input logic [       7:0] s_csr_req_tag,
    input logic [    1023:0] s_csr_req_wdata,
    input logic [     127:0] s_csr_req_wmask,
    input logic              m_csr_rsp_valid,
    input logic [       7:0] m_csr_rsp_tag,
    input logic              m_csr_rsp_err,
    input logic              s_dbg_req_valid,
    input logic              s_dbg_req_ready,
    input logic [ QID_W-1:0] s_dbg_req_qid,
    input logic [       2:0] s_dbg_req_op,
    input logic [       7:0] s_dbg_req_tag,
    input logic [    1023:0] s_dbg_req_wdata,
    input logic [     127:0] s_dbg_req_wmask,
    input logic              m_dbg_rsp_valid,
    input logic [       7:0] m_dbg_rsp_tag,
    input logic              m_dbg_rsp_err,
    input logic              m_dma_rd_valid,
    input logic              m_dma_rd_ready,
    input logic [      47:0] m_dma_rd_addr,
    input logic [      12:0] m_dma_rd_len,
    input logic [       7:0] m_dma_rd_tag,
    input logic              s_dma_rd_valid,
    input logic              s_dma_rd_ready,
    input logic              m_dma_wr_valid,
    input logic              m_dma_wr_ready,
    input logic [      47:0] m_dma_wr_addr,
    input logic [      12:0] m_dma_wr_len,
    input logic [       7:0] m_dma_wr_tag,
    input logic              m_dma_wrd_valid,
    input logic              m_dma_wrd_ready,
    input logic [DATA_W-1:0] m_dma_wrd_data,
    input logic              m_dma_wrd_last,
    input logic              s_dma_wrc_valid,
    input logic              m_err_valid,
    input logic [       3:0] m_err_code
);

  localparam int KEEP_W = DATA_W / 8;
  localparam int NBEATS = (128 + KEEP_W - 1) / KEEP_W;
  localparam logic [12:0] LINE_LEN = 13'd128;

  omr_ctx_client_chk #(
      .QID_W(QID_W),
      .NAME ("seg")
  ) u_seg_chk (
      .clk      (clk),
      .rst      (rst),
      .req_valid(s_seg_req_valid),
      .req_ready(s_seg_req_ready),
      .req_qid  (s_seg_req_qid),
      .req_op   (s_seg_req_op),
      .req_tag  (s_seg_req_tag),
      .req_wdata(s_seg_req_wdata),
      .req_wmask(s_seg_req_wmask),
      .rsp_valid(m_seg_rsp_valid),
      .rsp_tag  (m_seg_rsp_tag),
      .rsp_err  (m_seg_rsp_err)
  );

  omr_ctx_client_chk #(
      .QID_W(QID_W),
      .NAME ("resp")
  ) u_resp_chk (
      .clk      (clk),
      .rst      (rst),
      .req_valid(s_resp_req_valid),
      .req_ready(s_resp_req_ready),
      .req_qid  (s_resp_req_qid),
      .req_op   (s_resp_req_op),
      .req_tag  (s_resp_req_tag),
      .req_wdata(s_resp_req_wdata),
      .req_wmask(s_resp_req_wmask),
      .rsp_valid(m_resp_rsp_valid),
      .rsp_tag  (m_resp_rsp_tag),
      .rsp_err  (m_resp_rsp_err)
  );

  omr_ctx_client_chk #(
      .QID_W(QID_W),
      .NAME ("retx")
  ) u_retx_chk (
      .clk      (clk),
      .rst      (rst),
      .req_valid(s_retx_req_valid),
      .req_ready(s_retx_req_ready),
      .req_qid  (s_retx_req_qid),
      .req_op   (s_retx_req_op),
      .req_tag  (s_retx_req_tag),
      .req_wdata(s_retx_req_wdata),
      .req_wmask(s_retx_req_wmask),
      .rsp_valid(m_retx_rsp_valid),
      .rsp_tag  (m_retx_rsp_tag),
      .rsp_err  (m_retx_rsp_err)
  );

  omr_ctx_client_chk #(
      .QID_W(QID_W),
      .NAME ("cq")
  ) u_cq_chk (
      .clk      (clk),
      .rst      (rst),
      .req_valid(s_cq_req_valid),
      .req_ready(s_cq_req_ready),
      .req_qid  (s_cq_req_qid),
      .req_op   (s_cq_req_op),
      .req_tag  (s_cq_req_tag),
      .req_wdata(s_cq_req_wdata),
      .req_wmask(s_cq_req_wmask),
      .rsp_valid(m_cq_rsp_valid),
      .rsp_tag  (m_cq_rsp_tag),
      .rsp_err  (m_cq_rsp_err)
  );

  omr_ctx_client_chk #(
      .QID_W(QID_W),
      .NAME ("csr")
  ) u_csr_chk (
      .clk      (clk),
      .rst      (rst),
      .req_valid(s_csr_req_valid),
      .req_ready(s_csr_req_ready),
      .req_qid  (s_csr_req_qid),
      .req_op   (s_csr_req_op),
      .req_tag  (s_csr_req_tag),
      .req_wdata(s_csr_req_wdata),
      .req_wmask(s_csr_req_wmask),
      .rsp_valid(m_csr_rsp_valid),
      .rsp_tag  (m_csr_rsp_tag),
      .rsp_err  (m_csr_rsp_err)
  );

  omr_ctx_client_chk #(
      .QID_W(QID_W),
      .NAME ("dbg")
  ) u_dbg_chk (
      .clk      (clk),
      .rst      (rst),
      .req_valid(s_dbg_req_valid),
      .req_ready(s_dbg_req_ready),
      .req_qid  (s_dbg_req_qid),
      .req_op   (s_dbg_req_op),
      .req_tag  (s_dbg_req_tag),
      .req_wdata(s_dbg_req_wdata),
      .req_wmask(s_dbg_req_wmask),
      .rsp_valid(m_dbg_rsp_valid),
      .rsp_tag  (m_dbg_rsp_tag),
      .rsp_err  (m_dbg_rsp_err)
  );

  // Write requests accepted whose data beats are not all transferred, and the beat count of
  // the write whose data is being transferred.
  int unsigned wr_data_owed;
  int unsigned wr_data_owed_now;
  int unsigned wrd_beat;

  assign wr_data_owed_now = wr_data_owed + ((m_dma_wr_valid && m_dma_wr_ready) ? 1 : 0);

  always_ff @(posedge clk) begin
    if (rst) begin
      wr_data_owed <= 0;
      wrd_beat     <= 0;
    end else begin
      if (m_dma_wrd_valid && m_dma_wrd_ready && m_dma_wrd_last) begin
        wr_data_owed <= wr_data_owed_now - 1;
        wrd_beat     <= 0;
      end else begin
        wr_data_owed <= wr_data_owed_now;
        if (m_dma_wrd_valid && m_dma_wrd_ready) wrd_beat <= wrd_beat + 1;
      end
    end
  end

  a_rd_hold :
  assert property (@(posedge clk) disable iff (rst) m_dma_rd_valid && !m_dma_rd_ready |=>
      m_dma_rd_valid && $stable(
      m_dma_rd_addr
  ) && $stable(
      m_dma_rd_len
  ) && $stable(
      m_dma_rd_tag
  ))
  else $error("omr_ctx_port_chk: DMA read request dropped or changed before ready");

  a_rd_len :
  assert property (@(posedge clk) disable iff (rst) m_dma_rd_valid |-> m_dma_rd_len == LINE_LEN)
  else $error("omr_ctx_port_chk: DMA read length %0d is not one line", m_dma_rd_len);

  a_wr_hold :
  assert property (@(posedge clk) disable iff (rst) m_dma_wr_valid && !m_dma_wr_ready |=>
      m_dma_wr_valid && $stable(
      m_dma_wr_addr
  ) && $stable(
      m_dma_wr_len
  ) && $stable(
      m_dma_wr_tag
  ))
  else $error("omr_ctx_port_chk: DMA write request dropped or changed before ready");

  a_wr_len :
  assert property (@(posedge clk) disable iff (rst) m_dma_wr_valid |-> m_dma_wr_len == LINE_LEN)
  else $error("omr_ctx_port_chk: DMA write length %0d is not one line", m_dma_wr_len);

  a_wrd_hold :
  assert property (@(posedge clk) disable iff (rst) m_dma_wrd_valid && !m_dma_wrd_ready |=>
      m_dma_wrd_valid && $stable(
      m_dma_wrd_data
  ) && $stable(
      m_dma_wrd_last
  ))
  else $error("omr_ctx_port_chk: DMA write data dropped or changed before ready");

  a_wrd_owed :
  assert property (@(posedge clk) disable iff (rst)
      m_dma_wrd_valid && m_dma_wrd_ready |-> wr_data_owed_now > 0)
  else $error("omr_ctx_port_chk: DMA write data beat without a write request");

  a_wrd_last :
  assert property (@(posedge clk) disable iff (rst) m_dma_wrd_valid && m_dma_wrd_ready |->
      (m_dma_wrd_last == (wrd_beat == NBEATS - 1)))
  else $error("omr_ctx_port_chk: write data last flag on beat %0d of %0d", wrd_beat, NBEATS);

  a_valid_known :
  assert property (@(posedge clk) disable iff (rst) !$isunknown(
      {m_dma_rd_valid, m_dma_wr_valid, m_dma_wrd_valid, s_dma_rd_ready, m_err_valid}
  ))
  else $error("omr_ctx_port_chk: a DMA valid/ready or error valid output is unknown");

  a_err_code :
  assert property (@(posedge clk) disable iff (rst) m_err_valid |->
      (m_err_code == 4'(`OMR_ERR_CTX_FILL) || m_err_code == 4'(`OMR_ERR_CTX_WB)))
  else $error("omr_ctx_port_chk: error report with code %0h", m_err_code);

endmodule

bind omr_ctx omr_ctx_port_chk #(
    .QID_W (QID_W),
    .DATA_W(DATA_W)
) u_omr_ctx_port_chk (
    .clk             (clk),
    .rst             (rst),
    .s_seg_req_valid (s_seg_req_valid),
    .s_seg_req_ready (s_seg_req_ready),
    .s_seg_req_qid   (s_seg_req_qid),
    .s_seg_req_op    (s_seg_req_op),
    .s_seg_req_tag   (s_seg_req_tag),
    .s_seg_req_wdata (s_seg_req_wdata),
    .s_seg_req_wmask (s_seg_req_wmask),
    .m_seg_rsp_valid (m_seg_rsp_valid),
    .m_seg_rsp_tag   (m_seg_rsp_tag),
    .m_seg_rsp_err   (m_seg_rsp_err),
    .s_resp_req_valid(s_resp_req_valid),
    .s_resp_req_ready(s_resp_req_ready),
    .s_resp_req_qid  (s_resp_req_qid),
    .s_resp_req_op   (s_resp_req_op),
    .s_resp_req_tag  (s_resp_req_tag),
    .s_resp_req_wdata(s_resp_req_wdata),
    .s_resp_req_wmask(s_resp_req_wmask),
    .m_resp_rsp_valid(m_resp_rsp_valid),
    .m_resp_rsp_tag  (m_resp_rsp_tag),
    .m_resp_rsp_err  (m_resp_rsp_err),
    .s_retx_req_valid(s_retx_req_valid),
    .s_retx_req_ready(s_retx_req_ready),
    .s_retx_req_qid  (s_retx_req_qid),
    .s_retx_req_op   (s_retx_req_op),
    .s_retx_req_tag  (s_retx_req_tag),
    .s_retx_req_wdata(s_retx_req_wdata),
    .s_retx_req_wmask(s_retx_req_wmask),
    .m_retx_rsp_valid(m_retx_rsp_valid),
    .m_retx_rsp_tag  (m_retx_rsp_tag),
    .m_retx_rsp_err  (m_retx_rsp_err),
    .s_cq_req_valid  (s_cq_req_valid),
    .s_cq_req_ready  (s_cq_req_ready),
    .s_cq_req_qid    (s_cq_req_qid),
    .s_cq_req_op     (s_cq_req_op),
    .s_cq_req_tag    (s_cq_req_tag),
    .s_cq_req_wdata  (s_cq_req_wdata),
    .s_cq_req_wmask  (s_cq_req_wmask),
    .m_cq_rsp_valid  (m_cq_rsp_valid),
    .m_cq_rsp_tag    (m_cq_rsp_tag),
    .m_cq_rsp_err    (m_cq_rsp_err),
    .s_csr_req_valid (s_csr_req_valid),
    .s_csr_req_ready (s_csr_req_ready),
    .s_csr_req_qid   (s_csr_req_qid),
    .s_csr_req_op    (s_csr_req_op),
    .s_csr_req_tag   (s_csr_req_tag),
    .s_csr_req_wdata (s_csr_req_wdata),
    .s_csr_req_wmask (s_csr_req_wmask),
    .m_csr_rsp_valid (m_csr_rsp_valid),
    .m_csr_rsp_tag   (m_csr_rsp_tag),
    .m_csr_rsp_err   (m_csr_rsp_err),
    .s_dbg_req_valid (s_dbg_req_valid),
    .s_dbg_req_ready (s_dbg_req_ready),
    .s_dbg_req_qid   (s_dbg_req_qid),
    .s_dbg_req_op    (s_dbg_req_op),
    .s_dbg_req_tag   (s_dbg_req_tag),
    .s_dbg_req_wdata (s_dbg_req_wdata),
    .s_dbg_req_wmask (s_dbg_req_wmask),
    .m_dbg_rsp_valid (m_dbg_rsp_valid),
    .m_dbg_rsp_tag   (m_dbg_rsp_tag),
    .m_dbg_rsp_err   (m_dbg_rsp_err),
    .m_dma_rd_valid  (m_dma_rd_valid),
    .m_dma_rd_ready  (m_dma_rd_ready),
    .m_dma_rd_addr   (m_dma_rd_addr),
    .m_dma_rd_len    (m_dma_rd_len),
    .m_dma_rd_tag    (m_dma_rd_tag),
    .s_dma_rd_valid  (s_dma_rd_valid),
    .s_dma_rd_ready  (s_dma_rd_ready),
    .m_dma_wr_valid  (m_dma_wr_valid),
    .m_dma_wr_ready  (m_dma_wr_ready),
    .m_dma_wr_addr   (m_dma_wr_addr),
    .m_dma_wr_len    (m_dma_wr_len),
    .m_dma_wr_tag    (m_dma_wr_tag),
    .m_dma_wrd_valid (m_dma_wrd_valid),
    .m_dma_wrd_ready (m_dma_wrd_ready),
    .m_dma_wrd_data  (m_dma_wrd_data),
    .m_dma_wrd_last  (m_dma_wrd_last),
    .s_dma_wrc_valid (s_dma_wrc_valid),
    .m_err_valid     (m_err_valid),
    .m_err_code      (m_err_code)
);
