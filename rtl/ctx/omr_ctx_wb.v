// omr_ctx_wb: write-back path of the context cache.
// Function: a table of DEPTH write-backs without write response (qid, and the WAIT line that
//   waits for it), allocated in the lookup stage when a dirty line is replaced or flushed and
//   freed by the write completion; a qid compare over the table tells the lookup stage that a
//   qid must not be filled yet. The evicted lines wait in a WBQ_D-entry buffer (a two-port RAM)
//   and leave as one 128-byte DMA write each: the request, then ceil(128/(DATA_W/8)) data beats.
// Latency: a table entry is visible to the next lookup; a pushed line is offered on
//   m_dma_wr_* two cycles after its push; a completion frees its entry and clears the waiting
//   line's wait bit in the same cycle, and the compare excludes the entry completing in that
//   cycle.
// Handshakes: m_dma_wr and m_dma_wrd valid/ready, data only after its request; s_dma_wrc has
//   no ready. Table entries are reserved by the arbitration stage; buffer entries by E1.
// Ordering: table allocation order = hit FIFO order = write request order = completion order
//   (completions return in request order), so the table is a FIFO and the write tag is the
//   entry index. At most one write-back per qid is in flight: a line is only written back from
//   VALID, and a qid becomes VALID again only after its write-back completed.
`include "omr_defs.vh"

module omr_ctx_wb #(
    parameter QID_W  = 15,
    parameter LINE_W = 9,
    parameter WB_W   = 5,
    parameter DATA_W = 512,
    parameter WBQ_D  = 2
) (
    input  wire                       clk,              // clock
    input  wire                       rst,              // synchronous reset, active high
    // lookup stage
    input  wire [          QID_W-1:0] u_qid,            // qid compared with the table
    output wire                       match,            // it has a write-back in flight
    output wire [           WB_W-1:0] match_idx,        // its entry
    input  wire                       alloc,            // allocate an entry
    input  wire [          QID_W-1:0] alloc_qid,        // for this qid
    input  wire                       waiter,           // a WAIT line waits for an entry
    input  wire [           WB_W-1:0] waiter_idx,       // the entry
    input  wire [         LINE_W-1:0] waiter_line,      // the line
    output wire [             WB_W:0] free_cnt,         // free table entries
    // evicted lines from the execute stage
    input  wire                       q_push,           // push a line
    input  wire [    `OMR_ADDR_W-1:0] q_addr,           // DRAM address
    input  wire [`OMR_CTX_LINE_W-1:0] q_line,           // data
    output wire [$clog2(WBQ_D+1)-1:0] q_count,          // buffer occupancy
    // DMA write client
    output wire                       m_dma_wr_valid,   // write request
    input  wire                       m_dma_wr_ready,   // accepted
    output wire [    `OMR_ADDR_W-1:0] m_dma_wr_addr,    // address
    output wire [ `OMR_DMA_LEN_W-1:0] m_dma_wr_len,     // 128
    output wire [     `OMR_TAG_W-1:0] m_dma_wr_tag,     // table entry
    output wire                       m_dma_wrd_valid,  // data beat
    input  wire                       m_dma_wrd_ready,  // accepted
    output wire [         DATA_W-1:0] m_dma_wrd_data,   // beat, packed from lane 0
    output wire                       m_dma_wrd_last,   // last beat of the line
    input  wire                       s_dma_wrc_valid,  // completion (no ready)
    input  wire [     `OMR_TAG_W-1:0] s_dma_wrc_tag,    // its tag
    input  wire                       s_dma_wrc_err,    // SLVERR or DECERR
    // to the lookup stage and the error report
    output wire                       wbc_clr_valid,    // clear a line's write-back wait
    output wire [         LINE_W-1:0] wbc_clr_line,     // the line
    output wire                       werr_valid,       // the completing write-back failed
    output wire [          QID_W-1:0] werr_qid,         // its qid
    output wire                       ev_wb,            // a write-back request was accepted
    output wire                       ev_wb_err         // a write-back completed with an error
);

  localparam DEPTH = 1 << WB_W;
  localparam ADDR_W = `OMR_ADDR_W;
  localparam CLINE_W = `OMR_CTX_LINE_W;
  localparam TAG8_W = `OMR_TAG_W;
  localparam NB = CLINE_W / DATA_W;
  localparam NB_W = $clog2(NB);
  localparam DW_SH = $clog2(DATA_W);
  localparam [`OMR_DMA_LEN_W-1:0] LINE_LEN = `OMR_CTX_BYTES;
  localparam Q_W = ADDR_W + CLINE_W;

  generate
    if (WB_W < 1 || WB_W >= TAG8_W) begin : g_bad_wb_w
      $error("omr_ctx_wb: WB_W must be 1 .. 7 (the entry is the write tag)");
    end
    if (NB < 2 || NB * DATA_W != CLINE_W) begin : g_bad_data_w
      $error("omr_ctx_wb: DATA_W must divide the 1024-bit line into at least two beats");
    end
  endgenerate

  // ------------------------------------------------------------------------------------------
  // Write-back table
  // ------------------------------------------------------------------------------------------
  reg  [ DEPTH-1:0] v_reg;
  reg  [ DEPTH-1:0] v_next;
  reg  [ DEPTH-1:0] wv_reg;
  reg  [ DEPTH-1:0] wv_next;
  reg  [ QID_W-1:0] qid_reg  [0:DEPTH-1];
  reg  [LINE_W-1:0] wline_reg[0:DEPTH-1];
  reg  [  WB_W-1:0] head_reg;
  reg  [  WB_W-1:0] tail_reg;
  reg  [    WB_W:0] cnt_reg;
  reg  [    WB_W:0] cnt_next;
  reg  [ DEPTH-1:0] hit_vec;
  reg  [  WB_W-1:0] hit_idx;
  wire              cpl;

  assign cpl = s_dma_wrc_valid;

  // At most one entry holds a qid, so the match index is the OR of the matching indices.
  integer i;
  always @* begin
    hit_idx = {WB_W{1'b0}};
    for (i = 0; i < DEPTH; i = i + 1) begin
      hit_vec[i] = v_reg[i] && (qid_reg[i] == u_qid) && !(cpl && (head_reg == i[WB_W-1:0]));
      if (hit_vec[i]) begin
        hit_idx = hit_idx | i[WB_W-1:0];
      end
    end
  end

  assign match     = |hit_vec;
  assign match_idx = hit_idx;

  always @* begin
    v_next  = v_reg;
    wv_next = wv_reg;
    if (cpl) begin
      v_next[head_reg]  = 1'b0;
      wv_next[head_reg] = 1'b0;
    end
    if (alloc) begin
      v_next[tail_reg]  = 1'b1;
      wv_next[tail_reg] = 1'b0;
    end
    if (waiter) begin
      wv_next[waiter_idx] = 1'b1;
    end
  end

  always @* begin
    cnt_next = cnt_reg;
    if (alloc && !cpl) begin
      cnt_next = cnt_reg + 1'b1;
    end else if (cpl && !alloc) begin
      cnt_next = cnt_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      v_reg    <= {DEPTH{1'b0}};
      wv_reg   <= {DEPTH{1'b0}};
      head_reg <= {WB_W{1'b0}};
      tail_reg <= {WB_W{1'b0}};
      cnt_reg  <= {(WB_W + 1) {1'b0}};
    end else begin
      v_reg    <= v_next;
      wv_reg   <= wv_next;
      head_reg <= cpl ? head_reg + 1'b1 : head_reg;
      tail_reg <= alloc ? tail_reg + 1'b1 : tail_reg;
      cnt_reg  <= cnt_next;
    end
  end

  always @(posedge clk) begin
    if (alloc) begin
      qid_reg[tail_reg] <= alloc_qid;
    end
  end

  always @(posedge clk) begin
    if (waiter) begin
      wline_reg[waiter_idx] <= waiter_line;
    end
  end

  assign free_cnt      = DEPTH[WB_W:0] - cnt_reg;
  assign wbc_clr_valid = cpl && wv_reg[head_reg];
  assign wbc_clr_line  = wline_reg[head_reg];
  assign werr_valid    = cpl && s_dma_wrc_err;
  assign werr_qid      = qid_reg[head_reg];
  assign ev_wb_err     = werr_valid;

  // The tag is checked against the head by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TAG8_W-1:0] unused_wrc_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_wrc_tag = s_dma_wrc_tag;

  // ------------------------------------------------------------------------------------------
  // Evicted line buffer and the DMA write
  // ------------------------------------------------------------------------------------------
  wire [ Q_W-1:0] q_m_data;
  wire            q_m_valid;
  wire            q_m_ready;
  // Space is reserved at E1; only the bound checker reads s_ready.
  /* verilator lint_off UNUSEDSIGNAL */
  wire            q_s_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  reg             sent_reg;
  reg             sent_next;
  reg  [NB_W-1:0] beat_reg;
  reg  [NB_W-1:0] beat_next;
  reg  [WB_W-1:0] iss_reg;
  wire            wr_go;
  wire            wrd_go;
  wire            last_beat;

  // The buffer is a ring in a two-port RAM, read in every cycle at the head the next cycle
  // will have, so the head line is on the RAM's output in every cycle (no hold register is
  // needed). A line written in a cycle is not on the output in the next (the read of that
  // cycle returned the old word), so the head is offered one cycle later than its write.
  localparam QP_W = (WBQ_D > 1) ? $clog2(WBQ_D) : 1;
  localparam QC_W = $clog2(WBQ_D + 1);
  reg  [QP_W-1:0] lq_wr_reg;
  reg  [QP_W-1:0] lq_rd_reg;
  reg  [QC_W-1:0] lq_cnt_reg;
  reg             lq_wrote_reg;  // a line was written in the previous cycle
  reg  [QP_W-1:0] lq_wslot_reg;  // at this slot
  wire [QP_W-1:0] lq_rd_next;
  wire            lq_pop;

  function automatic [QP_W-1:0] lq_inc;
    input [QP_W-1:0] p;
    begin
      lq_inc = (p == WBQ_D[QP_W-1:0] - 1'b1) ? {QP_W{1'b0}} : p + 1'b1;
    end
  endfunction

  assign lq_pop     = q_m_valid && q_m_ready;
  assign lq_rd_next = lq_pop ? lq_inc(lq_rd_reg) : lq_rd_reg;
  assign q_s_ready  = (lq_cnt_reg != WBQ_D[QC_W-1:0]);
  assign q_m_valid  = (lq_cnt_reg != {QC_W{1'b0}}) && !(lq_wrote_reg && lq_wslot_reg == lq_rd_reg);
  assign q_count    = lq_cnt_reg;

  always @(posedge clk) begin
    if (rst) begin
      lq_wr_reg    <= {QP_W{1'b0}};
      lq_rd_reg    <= {QP_W{1'b0}};
      lq_cnt_reg   <= {QC_W{1'b0}};
      lq_wrote_reg <= 1'b0;
    end else begin
      if (q_push) lq_wr_reg <= lq_inc(lq_wr_reg);
      lq_rd_reg <= lq_rd_next;
      if (q_push && !lq_pop) lq_cnt_reg <= lq_cnt_reg + 1'b1;
      else if (lq_pop && !q_push) lq_cnt_reg <= lq_cnt_reg - 1'b1;
      lq_wrote_reg <= q_push;
    end
  end

  always @(posedge clk) begin
    if (q_push) lq_wslot_reg <= lq_wr_reg;
  end

  omr_ram_1r1w #(
      .WIDTH(Q_W),
      .DEPTH(WBQ_D),
      .LANES(1),
      .HOLD (0)
  ) u_line_ram (
      .clk    (clk),
      .wr_en  (q_push),
      .wr_mask(1'b1),
      .wr_addr(lq_wr_reg),
      .wr_data({q_line, q_addr}),
      .rd_en  (1'b1),
      .rd_addr(lq_rd_next),
      .rd_data(q_m_data)
  );

  assign wr_go     = m_dma_wr_valid && m_dma_wr_ready;
  assign wrd_go    = m_dma_wrd_valid && m_dma_wrd_ready;
  assign last_beat = (beat_reg == NB[NB_W-1:0] - 1'b1);
  assign q_m_ready = wrd_go && last_beat;

  always @* begin
    sent_next = sent_reg;
    if (wr_go) begin
      sent_next = 1'b1;
    end else if (wrd_go && last_beat) begin
      sent_next = 1'b0;
    end
  end

  always @* begin
    beat_next = beat_reg;
    if (wrd_go) begin
      beat_next = last_beat ? {NB_W{1'b0}} : beat_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      sent_reg <= 1'b0;
      beat_reg <= {NB_W{1'b0}};
      iss_reg  <= {WB_W{1'b0}};
    end else begin
      sent_reg <= sent_next;
      beat_reg <= beat_next;
      iss_reg  <= wr_go ? iss_reg + 1'b1 : iss_reg;
    end
  end

  assign m_dma_wr_valid  = q_m_valid && !sent_reg;
  assign m_dma_wr_addr   = q_m_data[ADDR_W-1:0];
  assign m_dma_wr_len    = LINE_LEN;
  assign m_dma_wr_tag    = {{(TAG8_W - WB_W) {1'b0}}, iss_reg};
  assign m_dma_wrd_valid = q_m_valid && sent_reg;
  assign m_dma_wrd_data  = q_m_data[ADDR_W+{beat_reg, {DW_SH{1'b0}}}+:DATA_W];
  assign m_dma_wrd_last  = last_beat;
  assign ev_wb           = wr_go;

endmodule
