// omr_ctx_exec: execute stage of the context cache: hit FIFO, data array, drain line
// register, merge and the response register.
// Function: takes one operation per cycle, round-robin between the hit FIFO (lookup results)
//   and the drain FIFO (requests of a filled line, dequeued from its logical queue). E1 reads
//   the data array bank of the way (one 1R1W bank per way) and the ROB payload; E2 merges the
//   payload under the byte mask, writes the line (hits) or the drain line register (drain),
//   pushes evicted lines and fill requests, frees the ROB entry and registers the response.
//   The drain line register is loaded from the fill assembly register and, when the drain
//   ends, written to its bank (fin write).
// Latency: a hit FIFO entry written in cycle t is in E1 at t+1 at the earliest and its response
//   is on the response register outputs at t+3.
// Handshakes: hit FIFO push has no ready (the arbitration stage reserved the entry); drain FIFO
//   m_valid/m_ready; the write-back and miss FIFO pushes are reserved at E1 from their counts.
// Hazards: an E1 read of the line E2 writes in the same cycle returns the old word; the read is
//   flagged and E2 takes the written line from the forwarding register. Bank and ROB read data
//   hold only in the cycle after the read (no hold register), which is E2: E2 never stalls,
//   and only an operation that read in E1 uses the data in E2. Write port: an E2 write wins; a
//   fin write waits at most one cycle, as E1 holds back writes to its bank meanwhile, and E1
//   holds back reads of the fin line until the fin write is done.
`include "omr_defs.vh"

module omr_ctx_exec #(
    parameter QID_W    = 15,
    parameter SET_W    = 7,
    parameter WAY_W    = 2,
    parameter ROB_W    = 8,
    parameter HQ_DEPTH = 4,
    parameter WBQ_D    = 2,
    parameter MF_D     = 4
) (
    input  wire                          clk,           // clock
    input  wire                          rst,           // synchronous reset, active high
    input  wire [       `OMR_ADDR_W-1:0] cfg_ctx_base,  // context table base address
    // hit FIFO push from the lookup stage
    input  wire                          hq_push,       // push an entry
    input  wire                          hq_rd,         // read the line at E1
    input  wire                          hq_wr,         // write the line at E2
    input  wire                          hq_pay,        // read the ROB payload at E1
    input  wire                          hq_mask,       // merge under the byte mask
    input  wire                          hq_evict,      // send the read line to write-back
    input  wire                          hq_fill,       // issue the fill of hq_qid
    input  wire                          hq_rsp,        // produce a response
    input  wire                          hq_rsp_line,   // the response carries the line
    input  wire                          hq_free,       // release the ROB entry
    input  wire                          hq_dbg,        // debug read
    input  wire [             SET_W-1:0] hq_set,        // set
    input  wire [             WAY_W-1:0] hq_way,        // way
    input  wire [             QID_W-1:0] hq_qid,        // qid of the fill
    input  wire [             QID_W-1:0] hq_vqid,       // qid of the written-back line
    input  wire [                   2:0] hq_client,     // client port index
    input  wire [        `OMR_TAG_W-1:0] hq_tag,        // client tag
    input  wire [             ROB_W-1:0] hq_idx,        // ROB entry
    input  wire [   `OMR_CTX_INFO_W-1:0] hq_info,       // debug information
    output wire [$clog2(HQ_DEPTH+1)-1:0] hq_count,      // hit FIFO occupancy
    // drain FIFO
    input  wire                          df_valid,      // a drained request is offered
    output wire                          df_ready,      // taken into E1
    input  wire [             ROB_W-1:0] df_idx,        // its ROB entry
    input  wire [                   2:0] df_client,     // client
    input  wire [        `OMR_TAG_W-1:0] df_tag,        // tag
    input  wire                          df_write,      // 1: WRITE, 0: READ
    // drain line register
    input  wire                          drn_load,      // load the fill assembly register
    input  wire [   `OMR_CTX_LINE_W-1:0] asm_line,      // the filled line
    input  wire                          drn_err,       // the fill failed
    input  wire                          fin_req,       // write the drained line to its bank
    input  wire [             SET_W-1:0] fin_set,       // its set
    input  wire [             WAY_W-1:0] fin_way,       // its way
    output wire                          fin_done,      // the fin write was done
    output wire                          drn_dirty,     // a drained WRITE changed the line,
                                                        // including one in E2 now
    // ROB payload
    output wire                          rob_rd_en,     // read a payload (E1)
    output wire [             ROB_W-1:0] rob_rd_idx,    // its entry
    input  wire [   `OMR_CTX_LINE_W-1:0] rob_wdata,     // payload data (E2)
    input  wire [   `OMR_CTX_MASK_W-1:0] rob_wmask,     // payload byte mask (E2)
    output wire                          rob_free_en,   // release an entry (E2)
    output wire [             ROB_W-1:0] rob_free_idx,  // that entry
    // write-back buffer push
    output wire                          wbq_push,      // push an evicted line
    output wire [       `OMR_ADDR_W-1:0] wbq_addr,      // its DRAM address
    output wire [   `OMR_CTX_LINE_W-1:0] wbq_line,      // its data
    input  wire [   $clog2(WBQ_D+1)-1:0] wbq_count,     // write-back buffer occupancy
    // miss FIFO push
    output wire                          mf_push,       // push a fill request
    output wire [       `OMR_ADDR_W-1:0] mf_addr,       // DRAM address
    output wire [             QID_W-1:0] mf_qid,        // qid
    output wire [             WAY_W-1:0] mf_way,        // way of the filled line
    input  wire [    $clog2(MF_D+1)-1:0] mf_count,      // miss FIFO occupancy
    // response register
    output wire                          rsp_valid,     // a response
    output wire [                   2:0] rsp_client,    // to this client port
    output wire [        `OMR_TAG_W-1:0] rsp_tag,       // tag
    output wire [   `OMR_CTX_LINE_W-1:0] rsp_data,      // line
    output wire                          rsp_err,       // fill error
    output wire [   `OMR_CTX_INFO_W-1:0] rsp_info,      // debug information
    output wire                          ev_dbg         // a debug read was executed
);

  localparam WAYS = 1 << WAY_W;
  localparam LINE_W = `OMR_CTX_LINE_W;
  localparam MASK_W = `OMR_CTX_MASK_W;
  localparam ADDR_W = `OMR_ADDR_W;
  localparam INFO_W = `OMR_CTX_INFO_W;
  localparam TAG8_W = `OMR_TAG_W;
  localparam LINE_SH = 7;
  // Hit FIFO entry fields
  localparam F_RD = 0;
  localparam F_WR = 1;
  localparam F_PAY = 2;
  localparam F_MASK = 3;
  localparam F_EVICT = 4;
  localparam F_FILL = 5;
  localparam F_RSP = 6;
  localparam F_RSPL = 7;
  localparam F_FREE = 8;
  localparam F_DBG = 9;
  localparam F_SET = 10;
  localparam F_WAY = F_SET + SET_W;
  localparam F_QID = F_WAY + WAY_W;
  localparam F_VQID = F_QID + QID_W;
  localparam F_CLIENT = F_VQID + QID_W;
  localparam F_TAG = F_CLIENT + 3;
  localparam F_IDX = F_TAG + TAG8_W;
  localparam F_INFO = F_IDX + ROB_W;
  localparam HQ_W = F_INFO + INFO_W;

  generate
    if (HQ_DEPTH < 3) begin : g_bad_hq_depth
      $error("omr_ctx_exec: HQ_DEPTH must be at least 3 for one entry per cycle");
    end
    if (QID_W + LINE_SH > ADDR_W) begin : g_bad_qid_w
      $error("omr_ctx_exec: QID_W too wide for the address");
    end
  endgenerate

  // ------------------------------------------------------------------------------------------
  // Hit FIFO
  // ------------------------------------------------------------------------------------------
  wire [HQ_W-1:0] hq_s_data;
  wire [HQ_W-1:0] hq_m_data;
  wire            hq_m_valid;
  wire            hq_m_ready;
  // Space is reserved by the arbitration stage; only the bound checker reads s_ready.
  /* verilator lint_off UNUSEDSIGNAL */
  wire            hq_s_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign hq_s_data = {
    hq_info,
    hq_idx,
    hq_tag,
    hq_client,
    hq_vqid,
    hq_qid,
    hq_way,
    hq_set,
    hq_dbg,
    hq_free,
    hq_rsp_line,
    hq_rsp,
    hq_fill,
    hq_evict,
    hq_mask,
    hq_pay,
    hq_wr,
    hq_rd
  };

  omr_sync_fifo #(
      .WIDTH(HQ_W),
      .DEPTH(HQ_DEPTH)
  ) u_hit_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(hq_push),
      .s_ready(hq_s_ready),
      .s_data (hq_s_data),
      .m_valid(hq_m_valid),
      .m_ready(hq_m_ready),
      .m_data (hq_m_data),
      .count  (hq_count)
  );

  wire             h_rd;
  wire             h_wr;
  wire             h_pay;
  wire             h_evict;
  wire             h_fill;
  wire [SET_W-1:0] h_set;
  wire [WAY_W-1:0] h_way;
  wire [ROB_W-1:0] h_idx;

  assign h_rd    = hq_m_data[F_RD];
  assign h_wr    = hq_m_data[F_WR];
  assign h_pay   = hq_m_data[F_PAY];
  assign h_evict = hq_m_data[F_EVICT];
  assign h_fill  = hq_m_data[F_FILL];
  assign h_set   = hq_m_data[F_SET+:SET_W];
  assign h_way   = hq_m_data[F_WAY+:WAY_W];
  assign h_idx   = hq_m_data[F_IDX+:ROB_W];

  // ------------------------------------------------------------------------------------------
  // E2 registers (declared here: E1 checks the bank E2 writes)
  // ------------------------------------------------------------------------------------------
  reg              e2_valid_reg;
  reg              e2_drn_reg;
  reg              e2_fwd_reg;
  reg  [ HQ_W-1:0] e2_op_reg;
  reg              fin_pend_reg;
  reg  [SET_W-1:0] fin_set_reg;
  reg  [WAY_W-1:0] fin_way_reg;
  reg              prio_drn_reg;
  reg              prio_drn_next;

  wire             e2_wr;
  wire [WAY_W-1:0] e2_way;
  wire [SET_W-1:0] e2_set;
  wire             fin_go;

  assign e2_wr  = e2_valid_reg && !e2_drn_reg && e2_op_reg[F_WR];
  assign e2_way = e2_op_reg[F_WAY+:WAY_W];
  assign e2_set = e2_op_reg[F_SET+:SET_W];
  // Write port: the E2 write takes its bank; the fin write takes it in any other cycle.
  assign fin_go = fin_pend_reg && !(e2_wr && (e2_way == fin_way_reg));

  // ------------------------------------------------------------------------------------------
  // E1: select the hit FIFO head or the drain FIFO head
  // ------------------------------------------------------------------------------------------
  wire h_fin_hold;
  wire h_fwd;
  wire wbq_space;
  wire mf_space;
  wire h_ok;
  wire sel_h;
  wire sel_d;
  wire e2_wbq_push;
  wire e2_mf_push;

  assign e2_wbq_push = e2_valid_reg && !e2_drn_reg && e2_op_reg[F_EVICT];
  assign e2_mf_push = e2_valid_reg && !e2_drn_reg && e2_op_reg[F_FILL];
  // Counts are registered: the entry E2 pushes now is not in them yet.
  assign wbq_space = ({1'b0, wbq_count} + {{($clog2(
      WBQ_D + 1
  )) {1'b0}}, e2_wbq_push}) < WBQ_D[$clog2(
      WBQ_D+1
  ):0];
  assign mf_space = ({1'b0, mf_count} + {{($clog2(
      MF_D + 1
  )) {1'b0}}, e2_mf_push}) < MF_D[$clog2(
      MF_D+1
  ):0];
  // A read of the fin line waits until its fin write is done (the bank holds the old line
  // until then); a write to the fin bank waits while the fin write waits, so that the fin
  // write finds its port free in the next cycle.
  assign h_fin_hold = fin_pend_reg &&
      ((h_rd && (fin_way_reg == h_way) && (fin_set_reg == h_set)) ||
       (h_wr && !fin_go && (fin_way_reg == h_way)));
  // The bank returns the old word for a read of the line E2 writes in this cycle.
  assign h_fwd = e2_wr && (e2_way == h_way) && (e2_set == h_set);
  assign h_ok = hq_m_valid && !h_fin_hold && (!h_evict || wbq_space) && (!h_fill || mf_space);
  assign sel_h = h_ok && (!df_valid || !prio_drn_reg);
  assign sel_d = df_valid && !sel_h;
  assign hq_m_ready = sel_h;
  assign df_ready = sel_d;

  // When both sides can go, they alternate.
  always @* begin
    prio_drn_next = prio_drn_reg;
    if (h_ok && df_valid) begin
      prio_drn_next = sel_h;
    end
  end

  assign rob_rd_en  = (sel_h && h_pay) || (sel_d && df_write);
  assign rob_rd_idx = sel_h ? h_idx : df_idx;

  // The drain entry is widened to the hit FIFO entry format for E2.
  reg [HQ_W-1:0] d_op;
  always @* begin
    d_op                = {HQ_W{1'b0}};
    d_op[F_PAY]         = df_write;
    d_op[F_MASK]        = 1'b1;
    d_op[F_RSP]         = 1'b1;
    d_op[F_RSPL]        = 1'b1;
    d_op[F_FREE]        = 1'b1;
    d_op[F_CLIENT+:3]   = df_client;
    d_op[F_TAG+:TAG8_W] = df_tag;
    d_op[F_IDX+:ROB_W]  = df_idx;
  end

  always @(posedge clk) begin
    if (rst) begin
      e2_valid_reg <= 1'b0;
      prio_drn_reg <= 1'b0;
    end else begin
      e2_valid_reg <= sel_h || sel_d;
      prio_drn_reg <= prio_drn_next;
    end
  end

  always @(posedge clk) begin
    if (sel_h || sel_d) begin
      e2_drn_reg <= sel_d;
      e2_fwd_reg <= sel_h && h_rd && h_fwd;
      e2_op_reg  <= sel_h ? hq_m_data : d_op;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Data array: one 1R1W bank per way, read in E1, written in E2 (hits) or by the fin write
  // ------------------------------------------------------------------------------------------
  wire [LINE_W-1:0] bank_rdata[0:WAYS-1];
  wire [LINE_W-1:0] new_line;
  wire [LINE_W-1:0] drn_line;

  genvar b;
  generate
    for (b = 0; b < WAYS; b = b + 1) begin : g_bank
      localparam [WAY_W-1:0] BW = b;
      wire              rd_b;
      wire              wr_b;
      wire              fin_b;
      wire [ SET_W-1:0] waddr_b;
      wire [LINE_W-1:0] wdata_b;

      assign rd_b    = sel_h && h_rd && (h_way == BW);
      assign wr_b    = e2_wr && (e2_way == BW);
      assign fin_b   = fin_go && (fin_way_reg == BW);
      assign waddr_b = wr_b ? e2_set : fin_set_reg;
      assign wdata_b = wr_b ? new_line : drn_line;

      omr_ram_1r1w #(
          .WIDTH(LINE_W),
          .DEPTH(1 << SET_W),
          .LANES(1),
          .HOLD (0)
      ) u_data_ram (
          .clk    (clk),
          .wr_en  (wr_b || fin_b),
          .wr_mask(1'b1),
          .wr_addr(waddr_b),
          .wr_data(wdata_b),
          .rd_en  (rd_b),
          .rd_addr(h_set),
          .rd_data(bank_rdata[b])
      );
    end
  endgenerate

  // Forwarding register: the line E2 wrote in the previous cycle, for the operation that read
  // the same line in that cycle (e2_fwd_reg).
  reg [LINE_W-1:0] fwd_line_reg;
  always @(posedge clk) begin
    if (e2_wr) begin
      fwd_line_reg <= new_line;
    end
  end

  // ------------------------------------------------------------------------------------------
  // E2: merge
  // ------------------------------------------------------------------------------------------
  reg     [LINE_W-1:0] drn_line_reg;
  reg     [LINE_W-1:0] drn_line_next;
  reg                  drn_dirty_reg;
  reg                  drn_dirty_next;
  reg     [LINE_W-1:0] mask_bits;
  wire    [LINE_W-1:0] old_line;
  wire    [LINE_W-1:0] merged;
  wire                 e2_pay;
  wire                 drn_wr;

  integer              k;
  always @* begin
    for (k = 0; k < MASK_W; k = k + 1) begin
      mask_bits[8*k+:8] = {8{rob_wmask[k]}};
    end
  end

  assign drn_line = drn_line_reg;
  assign old_line = e2_drn_reg ? drn_line_reg : (e2_fwd_reg ? fwd_line_reg : bank_rdata[e2_way]);
  assign merged   = (old_line & ~mask_bits) | (rob_wdata & mask_bits);
  assign e2_pay   = e2_op_reg[F_PAY];
  assign new_line = e2_pay ? (e2_op_reg[F_MASK] ? merged : rob_wdata) : old_line;
  // A failed fill leaves the drain line unused: its requests answer with rsp_err.
  assign drn_wr   = e2_valid_reg && e2_drn_reg && e2_pay && !drn_err;

  always @* begin
    drn_line_next = drn_line_reg;
    if (drn_load) begin
      drn_line_next = asm_line;
    end else if (drn_wr) begin
      drn_line_next = new_line;
    end
  end

  always @* begin
    drn_dirty_next = drn_dirty_reg;
    if (drn_load) begin
      drn_dirty_next = 1'b0;
    end else if (drn_wr) begin
      drn_dirty_next = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (drn_load || drn_wr) begin
      drn_line_reg <= drn_line_next;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      drn_dirty_reg <= 1'b0;
    end else begin
      drn_dirty_reg <= drn_dirty_next;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Fin write of the drained line
  // ------------------------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      fin_pend_reg <= 1'b0;
    end else if (fin_req) begin
      fin_pend_reg <= 1'b1;
    end else if (fin_go) begin
      fin_pend_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (fin_req) begin
      fin_set_reg <= fin_set;
      fin_way_reg <= fin_way;
    end
  end

  assign fin_done  = fin_go;
  assign drn_dirty = drn_dirty_next;

  // ------------------------------------------------------------------------------------------
  // E2 outputs: ROB free, write-back, fill request
  // ------------------------------------------------------------------------------------------
  wire [QID_W-1:0] e2_qid;
  wire [QID_W-1:0] e2_vqid;

  assign e2_qid = e2_op_reg[F_QID+:QID_W];
  assign e2_vqid = e2_op_reg[F_VQID+:QID_W];

  assign rob_free_en = e2_valid_reg && e2_op_reg[F_FREE];
  assign rob_free_idx = e2_op_reg[F_IDX+:ROB_W];

  assign wbq_push = e2_wbq_push;
  assign wbq_addr = cfg_ctx_base + {{(ADDR_W - QID_W - LINE_SH) {1'b0}}, e2_vqid, {LINE_SH{1'b0}}};
  assign wbq_line = old_line;

  assign mf_push = e2_mf_push;
  assign mf_addr = cfg_ctx_base + {{(ADDR_W - QID_W - LINE_SH) {1'b0}}, e2_qid, {LINE_SH{1'b0}}};
  assign mf_qid = e2_qid;
  assign mf_way = e2_way;

  assign ev_dbg = e2_valid_reg && e2_op_reg[F_DBG];

  // ------------------------------------------------------------------------------------------
  // Response register
  // ------------------------------------------------------------------------------------------
  reg               rsp_valid_reg;
  reg  [       2:0] rsp_client_reg;
  reg  [TAG8_W-1:0] rsp_tag_reg;
  reg  [LINE_W-1:0] rsp_data_reg;
  reg               rsp_err_reg;
  reg  [INFO_W-1:0] rsp_info_reg;
  wire              rsp_now;
  wire              rsp_err_now;

  assign rsp_now     = e2_valid_reg && e2_op_reg[F_RSP];
  assign rsp_err_now = e2_drn_reg && drn_err;

  always @(posedge clk) begin
    if (rst) begin
      rsp_valid_reg <= 1'b0;
    end else begin
      rsp_valid_reg <= rsp_now;
    end
  end

  always @(posedge clk) begin
    if (rsp_now) begin
      rsp_client_reg <= e2_op_reg[F_CLIENT+:3];
      rsp_tag_reg    <= e2_op_reg[F_TAG+:TAG8_W];
      rsp_data_reg   <= (e2_op_reg[F_RSPL] && !rsp_err_now) ? new_line : {LINE_W{1'b0}};
      rsp_err_reg    <= rsp_err_now;
      rsp_info_reg   <= e2_op_reg[F_INFO+:INFO_W];
    end
  end

  assign rsp_valid  = rsp_valid_reg;
  assign rsp_client = rsp_client_reg;
  assign rsp_tag    = rsp_tag_reg;
  assign rsp_data   = rsp_data_reg;
  assign rsp_err    = rsp_err_reg;
  assign rsp_info   = rsp_info_reg;

endmodule
