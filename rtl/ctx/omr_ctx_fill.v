// omr_ctx_fill: fill path and drain control of the context cache.
// Function: the miss FIFO of fill requests from the execute stage feeds the DMA read client;
//   the fill FIFO remembers each accepted read's qid and way (data returns in request order).
//   Read beats are assembled into one line; the drain then loads it into the execute stage's
//   line register and dequeues the line's logical queue (omr_dmq) one request per cycle into
//   the drain FIFO, until the queue is empty, every dequeue has returned, every drained request
//   has reached E2 and no request of the line was enqueued since the last dequeue was issued.
//   It then ends the drain: the line becomes VALID (dirty if a WRITE was drained) or, after a
//   fill error, INV, and the line register is written to its bank (fin write). A fill whose
//   qid is in the broken-queue set when its read is issued (brk_hit) drains as a fill error
//   without a report: the queue was reported by its failed write-back.
// Latency: a fill request is offered on m_dma_rd_* the cycle after its push. The drain starts
//   the cycle after the last beat; a drain of n requests ends about n + 4 cycles later, and
//   the next one starts in the cycle of its fin write (one or two cycles after the end).
// Handshakes: m_dma_rd and s_dma_rd valid/ready; dequeues are issued only with room for their
//   results in the drain FIFO (counting those in flight), since the dmq result has no ready.
// Ordering: the lookup stage enqueues one cycle after it decides; a dequeue sees enqueues done
//   before its issue cycle (omr_dmq orders a same-cycle dequeue first). So an enqueue in the
//   issue cycle, or a request decided in it or later (u_enq_now), sets the restart flag.
`include "omr_defs.vh"

module omr_ctx_fill #(
    parameter QID_W  = 15,
    parameter SET_W  = 7,
    parameter WAY_W  = 2,
    parameter ROB_W  = 8,
    parameter DATA_W = 512,
    parameter MF_D   = 4,
    parameter DF_D   = 6
) (
    input  wire                       clk,             // clock
    input  wire                       rst,             // synchronous reset, active high
    // fill requests from the execute stage
    input  wire                       mf_push,         // push a fill request
    input  wire [    `OMR_ADDR_W-1:0] mf_addr,         // DRAM address
    input  wire [          QID_W-1:0] mf_qid,          // qid
    input  wire [          WAY_W-1:0] mf_way,          // way
    output wire [ $clog2(MF_D+1)-1:0] mf_count,        // miss FIFO occupancy
    // DMA read client
    output wire                       m_dma_rd_valid,  // read request
    input  wire                       m_dma_rd_ready,  // accepted
    output wire [    `OMR_ADDR_W-1:0] m_dma_rd_addr,   // address
    output wire [ `OMR_DMA_LEN_W-1:0] m_dma_rd_len,    // 128
    output wire [     `OMR_TAG_W-1:0] m_dma_rd_tag,    // set of the line
    input  wire                       s_dma_rd_valid,  // read data beat
    output wire                       s_dma_rd_ready,  // taken
    input  wire [         DATA_W-1:0] s_dma_rd_data,   // beat
    input  wire [     `OMR_TAG_W-1:0] s_dma_rd_tag,    // tag of the request
    input  wire                       s_dma_rd_last,   // last beat of the request
    input  wire                       s_dma_rd_err,    // SLVERR or DECERR
    // dmq dequeue
    output wire                       deq_valid,       // dequeue the drained line's queue
    input  wire                       deq_ready,       // accepted
    output wire [    SET_W+WAY_W-1:0] deq_line,        // the line
    input  wire                       m_deq_valid,     // dequeue result
    input  wire [         ROB_W+11:0] m_deq_data,      // {idx, client, tag, write}
    input  wire                       m_deq_empty,     // the queue was empty
    // enqueues of the lookup stage
    input  wire                       enq_valid,       // dmq enqueue this cycle
    input  wire [    SET_W+WAY_W-1:0] enq_line,        // its line
    input  wire                       u_enq_now,       // enqueue decided this cycle
    input  wire [    SET_W+WAY_W-1:0] u_enq_line,      // its line
    // drain FIFO to the execute stage
    output wire                       df_valid,        // drained request
    input  wire                       df_ready,        // taken
    output wire [          ROB_W-1:0] df_idx,          // ROB entry
    output wire [                2:0] df_client,       // client
    output wire [     `OMR_TAG_W-1:0] df_tag,          // tag
    output wire                       df_write,        // 1: WRITE, 0: READ
    // execute stage line register
    output wire                       drn_load,        // load the assembled line
    output wire [`OMR_CTX_LINE_W-1:0] asm_line,        // assembled line
    output wire                       drn_err,         // the drained fill failed
    output wire                       fin_req,         // write the line to its bank
    output wire [          SET_W-1:0] fin_set,         // set
    output wire [          WAY_W-1:0] fin_way,         // way
    input  wire                       fin_done,        // the fin write was done
    input  wire                       drn_dirty,       // a drained WRITE changed the line
    // drain end, to the lookup stage
    output wire                       term_valid,      // the drained line leaves FILL
    output wire [    SET_W+WAY_W-1:0] term_line,       // that line
    output wire                       term_ok,         // VALID (1) or INV (0)
    output wire                       term_dirty,      // dirty
    // broken-queue set query
    output wire [          QID_W-1:0] brk_qid,         // qid of the read at the FIFO head
    input  wire                       brk_hit,         // it is in the broken-queue set
    output wire                       brk_fill,        // a broken queue's fill drains (pulse)
    // fill error report
    input  wire                       ferr_block,      // the error port is taken this cycle
    output wire                       ferr_valid,      // a fill failed
    output wire [          QID_W-1:0] ferr_qid         // its qid
);

  localparam LINE_W = SET_W + WAY_W;
  localparam CLINE_W = `OMR_CTX_LINE_W;
  localparam ADDR_W = `OMR_ADDR_W;
  localparam TAG8_W = `OMR_TAG_W;
  localparam NB = CLINE_W / DATA_W;
  localparam NB_W = $clog2(NB);
  localparam SETS = 1 << SET_W;
  localparam FF_W = QID_W + WAY_W + 1;  // {broken, way, qid}
  localparam MF_W = ADDR_W + QID_W + WAY_W;
  localparam DF_W = ROB_W + 12;
  localparam DF_CNT_W = $clog2(DF_D + 1);
  localparam [`OMR_DMA_LEN_W-1:0] LINE_LEN = `OMR_CTX_BYTES;

  generate
    if (NB < 2 || NB * DATA_W != CLINE_W) begin : g_bad_data_w
      $error("omr_ctx_fill: DATA_W must divide the 1024-bit line into at least two beats");
    end
    if (DF_D < 2) begin : g_bad_df_d
      $error("omr_ctx_fill: DF_D must be at least 2");
    end
  endgenerate

  // ------------------------------------------------------------------------------------------
  // Miss FIFO and fill FIFO
  // ------------------------------------------------------------------------------------------
  wire [          MF_W-1:0] mf_m_data;
  wire                      mf_m_valid;
  wire                      mf_m_ready;
  wire                      ff_s_ready;
  wire [          FF_W-1:0] ff_m_data;
  wire                      ff_m_ready;
  wire                      rd_go;
  // Space is reserved at E1 (miss FIFO) and by one fill per set (fill FIFO); the ready and
  // count outputs not used here are read by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                      mf_s_ready;
  wire                      ff_m_valid;
  wire [$clog2(SETS+1)-1:0] ff_count;
  /* verilator lint_on UNUSEDSIGNAL */

  omr_sync_fifo #(
      .WIDTH(MF_W),
      .DEPTH(MF_D)
  ) u_miss_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(mf_push),
      .s_ready(mf_s_ready),
      .s_data ({mf_way, mf_qid, mf_addr}),
      .m_valid(mf_m_valid),
      .m_ready(mf_m_ready),
      .m_data (mf_m_data),
      .count  (mf_count)
  );

  assign rd_go      = mf_m_valid && ff_s_ready && m_dma_rd_ready;
  assign mf_m_ready = rd_go;
  assign brk_qid    = mf_m_data[ADDR_W+:QID_W];

  generate
    if (SETS > 16) begin : g_ff_ram
      omr_ram_fifo #(
          .WIDTH(FF_W),
          .DEPTH(SETS)
      ) u_fill_fifo (
          .clk    (clk),
          .rst    (rst),
          .s_valid(rd_go),
          .s_ready(ff_s_ready),
          .s_data ({brk_hit, mf_m_data[ADDR_W+:FF_W-1]}),
          .m_valid(ff_m_valid),
          .m_ready(ff_m_ready),
          .m_data (ff_m_data),
          .count  (ff_count)
      );
    end else begin : g_ff_flop
      omr_sync_fifo #(
          .WIDTH(FF_W),
          .DEPTH(SETS)
      ) u_fill_fifo (
          .clk    (clk),
          .rst    (rst),
          .s_valid(rd_go),
          .s_ready(ff_s_ready),
          .s_data ({brk_hit, mf_m_data[ADDR_W+:FF_W-1]}),
          .m_valid(ff_m_valid),
          .m_ready(ff_m_ready),
          .m_data (ff_m_data),
          .count  (ff_count)
      );
    end
  endgenerate

  // The read tag is the set of the line, zero-extended or cut to the tag width.
  wire [SET_W+TAG8_W-1:0] rd_tag_ext;
  assign rd_tag_ext     = {{TAG8_W{1'b0}}, mf_m_data[ADDR_W+:SET_W]};
  assign m_dma_rd_valid = mf_m_valid && ff_s_ready;
  assign m_dma_rd_addr  = mf_m_data[ADDR_W-1:0];
  assign m_dma_rd_len   = LINE_LEN;
  assign m_dma_rd_tag   = rd_tag_ext[TAG8_W-1:0];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SET_W-1:0] unused_tag_ext;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_tag_ext = rd_tag_ext[SET_W+TAG8_W-1:TAG8_W];

  // ------------------------------------------------------------------------------------------
  // Line assembly
  // ------------------------------------------------------------------------------------------
  reg  [CLINE_W-1:0] asm_line_reg;
  reg                asm_full_reg;
  reg                asm_full_next;
  reg                asm_err_reg;
  reg                asm_brk_reg;
  reg  [  QID_W-1:0] asm_qid_reg;
  reg  [  WAY_W-1:0] asm_way_reg;
  reg  [   NB_W-1:0] beat_reg;
  wire               beat_go;
  wire               beat_last;
  wire               drn_start;
  // The tag and last flag are checked by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [   TAG8_W:0] unused_rd;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_rd      = {s_dma_rd_tag, s_dma_rd_last};
  assign s_dma_rd_ready = !asm_full_reg;
  assign beat_go        = s_dma_rd_valid && !asm_full_reg;
  assign beat_last      = (beat_reg == NB[NB_W-1:0] - 1'b1);
  assign ff_m_ready     = beat_go && beat_last;

  genvar g;
  generate
    for (g = 0; g < NB; g = g + 1) begin : g_beat
      always @(posedge clk) begin
        if (beat_go && (beat_reg == g[NB_W-1:0])) begin
          asm_line_reg[g*DATA_W+:DATA_W] <= s_dma_rd_data;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (beat_go) begin
      asm_err_reg <= s_dma_rd_err || ((beat_reg != {NB_W{1'b0}}) && asm_err_reg);
    end
  end

  always @(posedge clk) begin
    if (beat_go && beat_last) begin
      asm_qid_reg <= ff_m_data[QID_W-1:0];
      asm_way_reg <= ff_m_data[QID_W+:WAY_W];
      asm_brk_reg <= ff_m_data[FF_W-1];
    end
  end

  always @* begin
    asm_full_next = asm_full_reg;
    if (beat_go && beat_last) begin
      asm_full_next = 1'b1;
    end else if (drn_start) begin
      asm_full_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      asm_full_reg <= 1'b0;
      beat_reg     <= {NB_W{1'b0}};
    end else begin
      asm_full_reg <= asm_full_next;
      if (beat_go) begin
        beat_reg <= beat_last ? {NB_W{1'b0}} : beat_reg + 1'b1;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Drain control
  // ------------------------------------------------------------------------------------------
  reg                 act_reg;
  reg                 act_next;
  reg                 fin_wait_reg;
  reg                 fin_wait_next;
  reg  [   SET_W-1:0] dq_set_reg;
  reg  [   WAY_W-1:0] dq_way_reg;
  reg                 dq_err_reg;
  reg                 empty_reg;
  reg                 empty_next;
  reg                 flag_reg;
  reg                 flag_next;
  reg  [DF_CNT_W-1:0] infl_reg;
  reg  [DF_CNT_W-1:0] infl_next;
  wire [  LINE_W-1:0] dq_line;
  wire [DF_CNT_W-1:0] df_count;
  wire                df_s_ready;
  wire                issue;
  wire                u_hit;
  wire                e_hit;
  wire                term;
  wire                quiet;

  assign dq_line = {dq_set_reg, dq_way_reg};
  assign u_hit = u_enq_now && (u_enq_line == dq_line);
  assign e_hit = enq_valid && (enq_line == dq_line);
  // The next drain may load the line register in the cycle the previous fin write reads it.
  assign drn_start = asm_full_reg && (!act_reg || (fin_wait_reg && fin_done)) &&
      !(asm_err_reg && ferr_block);
  // Dequeues run ahead of the results; an empty result stops them in its own cycle.
  assign deq_valid = act_reg && !fin_wait_reg && !empty_reg &&
      !(m_deq_valid && m_deq_empty) &&
      (({1'b0, df_count} + {1'b0, infl_reg}) < DF_D[DF_CNT_W:0]);
  assign deq_line = dq_line;
  assign issue = deq_valid && deq_ready;
  // Nothing of the drain is left in flight or in the drain FIFO. The last request may be in
  // E2: it updates the line register at the end of this cycle, before the fin write reads it.
  assign quiet     = act_reg && !fin_wait_reg && empty_reg && (infl_reg == {DF_CNT_W{1'b0}}) &&
      !df_valid;
  assign term = quiet && !flag_reg && !u_hit;

  always @* begin
    infl_next = infl_reg;
    if (issue && !m_deq_valid) begin
      infl_next = infl_reg + 1'b1;
    end else if (m_deq_valid && !issue) begin
      infl_next = infl_reg - 1'b1;
    end
  end

  // empty_reg: the last dequeue result said empty; dequeuing stops. A request enqueued after
  // the last dequeue was issued (flag) makes the drain dequeue again.
  always @* begin
    empty_next = empty_reg;
    if (drn_start) begin
      empty_next = 1'b0;
    end else if (m_deq_valid) begin
      empty_next = m_deq_empty;
    end else if (act_reg && empty_reg && (infl_reg == {DF_CNT_W{1'b0}}) &&
                 (flag_reg || u_hit)) begin
      empty_next = 1'b0;
    end
  end

  always @* begin
    flag_next = flag_reg || u_hit;
    if (drn_start) begin
      flag_next = 1'b0;
    end else if (issue) begin
      flag_next = e_hit || u_hit;
    end
  end

  // term needs !fin_wait_reg, so it never meets fin_done; drn_start may meet fin_done.
  always @* begin
    act_next      = act_reg;
    fin_wait_next = fin_wait_reg;
    if (fin_wait_reg && fin_done) begin
      fin_wait_next = 1'b0;
      act_next      = 1'b0;
    end
    if (term) begin
      if (dq_err_reg) begin
        act_next = 1'b0;
      end else begin
        fin_wait_next = 1'b1;
      end
    end
    if (drn_start) begin
      act_next = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      act_reg      <= 1'b0;
      fin_wait_reg <= 1'b0;
      empty_reg    <= 1'b0;
      flag_reg     <= 1'b0;
      infl_reg     <= {DF_CNT_W{1'b0}};
    end else begin
      act_reg      <= act_next;
      fin_wait_reg <= fin_wait_next;
      empty_reg    <= empty_next;
      flag_reg     <= flag_next;
      infl_reg     <= infl_next;
    end
  end

  always @(posedge clk) begin
    if (drn_start) begin
      dq_set_reg <= asm_qid_reg[SET_W-1:0];
      dq_way_reg <= asm_way_reg;
      dq_err_reg <= asm_err_reg || asm_brk_reg;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Drain FIFO
  // ------------------------------------------------------------------------------------------
  wire [DF_W-1:0] df_m_data;
  // Dequeues are issued only with room for their results.
  /* verilator lint_off UNUSEDSIGNAL */
  wire            df_s_ready_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign df_s_ready_unused = df_s_ready;

  omr_sync_fifo #(
      .WIDTH(DF_W),
      .DEPTH(DF_D)
  ) u_drain_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(m_deq_valid && !m_deq_empty),
      .s_ready(df_s_ready),
      .s_data (m_deq_data),
      .m_valid(df_valid),
      .m_ready(df_ready),
      .m_data (df_m_data),
      .count  (df_count)
  );

  assign df_write   = df_m_data[0];
  assign df_tag     = df_m_data[1+:TAG8_W];
  assign df_client  = df_m_data[1+TAG8_W+:3];
  assign df_idx     = df_m_data[4+TAG8_W+:ROB_W];

  assign drn_load   = drn_start;
  assign asm_line   = asm_line_reg;
  assign drn_err    = dq_err_reg;
  assign fin_req    = term && !dq_err_reg;
  assign fin_set    = dq_set_reg;
  assign fin_way    = dq_way_reg;
  assign term_valid = term;
  assign term_line  = dq_line;
  assign term_ok    = !dq_err_reg;
  assign term_dirty = drn_dirty;
  assign ferr_valid = drn_start && asm_err_reg && !asm_brk_reg;
  assign brk_fill   = drn_start && asm_brk_reg;
  assign ferr_qid   = asm_qid_reg;

endmodule
