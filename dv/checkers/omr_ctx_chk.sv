// omr_ctx_chk: bound checker of the omr_ctx ports and of the links between its submodules.
// Client side: ready only with valid, at most one request accepted per cycle, at most one
// response per cycle, never more responses than accepted requests per client. DMA side: read
// and write requests and write data held with stable payload until ready, length 128, address
// a whole number of lines above cfg_ctx_base, write data only after its request,
// ceil(128/KEEP_W) beats per write with last on the final one.
// Error report: only the two context codes. Internal: the dmq always takes an enqueue and a
// dequeue result always names the drained line.
`include "omr_defs.vh"

module omr_ctx_chk #(
    parameter int QID_W  = 15,
    parameter int DATA_W = 512,
    parameter int LIDX_W = 9
) (
    input logic              clk,
    input logic              rst,
    input logic [       5:0] cl_valid,
    input logic [       5:0] cl_ready,
    input logic [       5:0] rsp_v,
    input logic              m_dma_rd_valid,
    input logic              m_dma_rd_ready,
    input logic [      47:0] m_dma_rd_addr,
    input logic [      12:0] m_dma_rd_len,
    input logic [       7:0] m_dma_rd_tag,
    input logic              m_dma_wr_valid,
    input logic              m_dma_wr_ready,
    input logic [      47:0] m_dma_wr_addr,
    input logic [      12:0] m_dma_wr_len,
    input logic [       7:0] m_dma_wr_tag,
    input logic              m_dma_wrd_valid,
    input logic              m_dma_wrd_ready,
    input logic [DATA_W-1:0] m_dma_wrd_data,
    input logic              m_dma_wrd_last,
    input logic [      47:0] cfg_ctx_base,
    input logic              m_err_valid,
    input logic [       3:0] m_err_code,
    input logic              enq_valid,
    input logic              enq_ready,
    input logic              m_deq_valid,
    input logic [LIDX_W-1:0] m_deq_line,
    input logic [LIDX_W-1:0] deq_line
);

  localparam int NB = 1024 / DATA_W;
  localparam logic [7:0] ERR_FILL = `OMR_ERR_CTX_FILL;
  localparam logic [7:0] ERR_WB = `OMR_ERR_CTX_WB;

  int                out_cnt     [6];
  int                wr_req_cnt;
  int                wrd_beats;
  logic [LIDX_W-1:0] deq_line_d1;
  logic [LIDX_W-1:0] deq_line_d2;

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int c = 0; c < 6; c++) out_cnt[c] <= 0;
      wr_req_cnt <= 0;
      wrd_beats  <= 0;
    end else begin
      for (int c = 0; c < 6; c++) begin
        out_cnt[c] <= out_cnt[c] + ((cl_valid[c] && cl_ready[c]) ? 1 : 0) - (rsp_v[c] ? 1 : 0);
      end
      wr_req_cnt <= wr_req_cnt + ((m_dma_wr_valid && m_dma_wr_ready) ? 1 : 0) -
          ((m_dma_wrd_valid && m_dma_wrd_ready && m_dma_wrd_last) ? 1 : 0);
      if (m_dma_wrd_valid && m_dma_wrd_ready) begin
        wrd_beats <= m_dma_wrd_last ? 0 : wrd_beats + 1;
      end
    end
  end

  // The dmq answers a dequeue two cycles after it was taken (its LATENCY).
  always_ff @(posedge clk) begin
    deq_line_d1 <= deq_line;
    deq_line_d2 <= deq_line_d1;
  end

  a_ready_valid :
  assert property (@(posedge clk) disable iff (rst) (cl_ready & ~cl_valid) == 6'd0)
  else $error("omr_ctx_chk: ready to a client without a request");

  a_one_accept :
  assert property (@(posedge clk) disable iff (rst) $onehot0(cl_ready & cl_valid))
  else $error("omr_ctx_chk: two requests accepted in one cycle");

  a_one_rsp :
  assert property (@(posedge clk) disable iff (rst) $onehot0(rsp_v))
  else $error("omr_ctx_chk: two responses in one cycle");

  generate
    for (genvar c = 0; c < 6; c++) begin : g_cl
      a_rsp_owed :
      assert property (@(posedge clk) disable iff (rst) rsp_v[c] |-> out_cnt[c] > 0)
      else $error("omr_ctx_chk: response to client %0d without an outstanding request", c);
    end
  endgenerate

  omr_stream_chk #(
      .W  ($bits({m_dma_rd_addr, m_dma_rd_len, m_dma_rd_tag})),
      .MSG("omr_ctx_chk: DMA read request withdrawn or changed before ready")
  ) a_rd_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_dma_rd_valid),
      .ready(m_dma_rd_ready),
      .data ({m_dma_rd_addr, m_dma_rd_len, m_dma_rd_tag})
  );

  a_rd_len :
  assert property (@(posedge clk) disable iff (rst) m_dma_rd_valid |-> m_dma_rd_len == 13'd128)
  else $error("omr_ctx_chk: DMA read length %0d", m_dma_rd_len);

  // The address is cfg_ctx_base + qid*128; the base need not be aligned.
  logic [47:0] rd_off;
  logic [47:0] wr_off;
  assign rd_off = m_dma_rd_addr - cfg_ctx_base;
  assign wr_off = m_dma_wr_addr - cfg_ctx_base;

  a_rd_line :
  assert property (@(posedge clk) disable iff (rst) m_dma_rd_valid |-> rd_off[6:0] == 7'd0)
  else $error("omr_ctx_chk: DMA read address is not cfg_ctx_base plus a whole line");

  a_wr_line :
  assert property (@(posedge clk) disable iff (rst) m_dma_wr_valid |-> wr_off[6:0] == 7'd0)
  else $error("omr_ctx_chk: DMA write address is not cfg_ctx_base plus a whole line");

  omr_stream_chk #(
      .W  ($bits({m_dma_wr_addr, m_dma_wr_len, m_dma_wr_tag})),
      .MSG("omr_ctx_chk: DMA write request withdrawn or changed before ready")
  ) a_wr_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_dma_wr_valid),
      .ready(m_dma_wr_ready),
      .data ({m_dma_wr_addr, m_dma_wr_len, m_dma_wr_tag})
  );

  a_wr_len :
  assert property (@(posedge clk) disable iff (rst) m_dma_wr_valid |-> m_dma_wr_len == 13'd128)
  else $error("omr_ctx_chk: DMA write length %0d", m_dma_wr_len);

  omr_stream_chk #(
      .W  ($bits({m_dma_wrd_data, m_dma_wrd_last})),
      .MSG("omr_ctx_chk: DMA write data withdrawn or changed before ready")
  ) a_wrd_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_dma_wrd_valid),
      .ready(m_dma_wrd_ready),
      .data ({m_dma_wrd_data, m_dma_wrd_last})
  );

  a_wrd_after_req :
  assert property (@(posedge clk) disable iff (rst) m_dma_wrd_valid |-> wr_req_cnt > 0)
  else $error("omr_ctx_chk: DMA write data before its request");

  a_wrd_last :
  assert property (@(posedge clk) disable iff (rst)
      m_dma_wrd_valid |-> m_dma_wrd_last == (wrd_beats == NB - 1))
  else $error("omr_ctx_chk: write of %0d beats has last at beat %0d", NB, wrd_beats);

  a_err_code :
  assert property (@(posedge clk) disable iff (rst)
      m_err_valid |-> (m_err_code == ERR_FILL[3:0]) || (m_err_code == ERR_WB[3:0]))
  else $error("omr_ctx_chk: error code %h", m_err_code);

  a_enq_taken :
  assert property (@(posedge clk) disable iff (rst) enq_valid |-> enq_ready)
  else $error("omr_ctx_chk: the dmq refused an enqueue (slot reservation broken)");

  a_deq_line :
  assert property (@(posedge clk) disable iff (rst) m_deq_valid |-> m_deq_line == deq_line_d2)
  else $error("omr_ctx_chk: dequeue result for another line");

endmodule

bind omr_ctx omr_ctx_chk #(
    .QID_W (QID_W),
    .DATA_W(DATA_W),
    .LIDX_W(LINE_IDX_W)
) u_omr_ctx_chk (
    .clk(clk),
    .rst(rst),
    .cl_valid(cl_valid),
    .cl_ready(cl_ready),
    .rsp_v({
      m_dbg_rsp_valid,
      m_csr_rsp_valid,
      m_cq_rsp_valid,
      m_retx_rsp_valid,
      m_resp_rsp_valid,
      m_seg_rsp_valid
    }),
    .m_dma_rd_valid(m_dma_rd_valid),
    .m_dma_rd_ready(m_dma_rd_ready),
    .m_dma_rd_addr(m_dma_rd_addr),
    .m_dma_rd_len(m_dma_rd_len),
    .m_dma_rd_tag(m_dma_rd_tag),
    .m_dma_wr_valid(m_dma_wr_valid),
    .m_dma_wr_ready(m_dma_wr_ready),
    .m_dma_wr_addr(m_dma_wr_addr),
    .m_dma_wr_len(m_dma_wr_len),
    .m_dma_wr_tag(m_dma_wr_tag),
    .m_dma_wrd_valid(m_dma_wrd_valid),
    .m_dma_wrd_ready(m_dma_wrd_ready),
    .m_dma_wrd_data(m_dma_wrd_data),
    .m_dma_wrd_last(m_dma_wrd_last),
    .cfg_ctx_base(cfg_ctx_base),
    .m_err_valid(m_err_valid),
    .m_err_code(m_err_code),
    .enq_valid(enq_valid),
    .enq_ready(enq_ready),
    .m_deq_valid(m_deq_valid),
    .m_deq_line(m_deq_line),
    .deq_line(deq_line)
);
