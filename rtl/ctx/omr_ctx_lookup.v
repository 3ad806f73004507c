// omr_ctx_lookup: the lookup decision stage of the context cache.
// Function: registers the request granted in the arbitration stage (A) into the decision stage
//   (U) while the tag RAM (omr_ctx_tag) reads its set. In U it compares tags and selects ways
//   (omr_ctx_way) from the line state of the set (omr_ctx_lines: INV, VALID, WAIT, FILL,
//   dirty, write-back wait, NRU bit) and decides: hit,
//   merge into the line's logical queue, allocate a victim (fill now, or WAIT for the set's
//   fill slot or for a write-back of the same qid), park in the set's queue (omr_ctx_park), or
//   a response without line access. It updates the line and tag state in the same cycle, so
//   the next request sees it; omr_ctx_lines also offers restarts of waiting sets.
// Latency: the request enters U one cycle after acceptance; the hit FIFO entry, the park and
//   write-back table updates are written at the end of U; the dmq enqueue one cycle later.
// Handshakes: none inside; the arbitration stage reserves every resource U may consume (hit
//   FIFO entry, write-back entry, dmq slot; a park slot exists for every ROB entry), so U never
//   stalls.
// Ordering: only U writes tags; the tag RAM read in A misses the write of the request in U in
//   the same cycle, so that write is bypassed. Line state is read from flops in U directly.
//   A line leaves FILL only through drain termination (term_*), which never targets a line U
//   updates in the same cycle (U does not update FILL lines); wbc_clr_* targets WAIT lines with
//   the write-back wait bit, which U does not update either.
`include "omr_defs.vh"

module omr_ctx_lookup #(
    parameter QID_W = 15,
    parameter SET_W = 7,
    parameter WAY_W = 2,
    parameter ROB_W = 8,
    parameter WB_W  = 5
) (
    input  wire                       clk,             // clock
    input  wire                       rst,             // synchronous reset, active high
    // A stage: request granted this cycle
    input  wire                       a_valid,         // a request is granted
    input  wire [                1:0] a_kind,          // client, parked head or restart
    input  wire [  `OMR_CTX_OP_W-1:0] a_op,            // operation
    input  wire [          QID_W-1:0] a_qid,           // qid, {set, way} or restart set
    input  wire [                2:0] a_client,        // client port index
    input  wire [     `OMR_TAG_W-1:0] a_tag,           // client tag
    input  wire [          ROB_W-1:0] a_idx,           // ROB entry of the request
    // U stage request, to the write-back table and the park records
    output wire                       u_valid,         // a request is in U
    output wire [          QID_W-1:0] u_qid,           // qid in U
    output wire                       u_from_rty,      // the request in U is a parked head
    input  wire                       wb_match,        // qid has a write-back in flight
    input  wire [           WB_W-1:0] wb_match_idx,    // its write-back table entry
    input  wire                       park_match,      // an older request of qid is parked
    input  wire                       park_busy,       // the set has parked requests
    // hit FIFO entry (execute stage)
    output wire                       hq_push,         // push an entry
    output wire                       hq_rd,           // read the line at E1
    output wire                       hq_wr,           // write the line at E2
    output wire                       hq_pay,          // read the ROB payload at E1
    output wire                       hq_mask,         // merge under the byte mask
    output wire                       hq_evict,        // send the read line to write-back
    output wire                       hq_fill,         // issue the fill of hq_qid
    output wire                       hq_rsp,          // produce a response
    output wire                       hq_rsp_line,     // the response carries the line
    output wire                       hq_free,         // release the ROB entry
    output wire                       hq_dbg,          // debug read
    output wire [          SET_W-1:0] hq_set,          // set
    output wire [          WAY_W-1:0] hq_way,          // way
    output wire [          QID_W-1:0] hq_qid,          // qid of the fill
    output wire [          QID_W-1:0] hq_vqid,         // qid of the written-back line
    output wire [                2:0] hq_client,       // client port index
    output wire [     `OMR_TAG_W-1:0] hq_tag,          // client tag
    output wire [          ROB_W-1:0] hq_idx,          // ROB entry
    output wire [`OMR_CTX_INFO_W-1:0] hq_info,         // debug information
    // dmq enqueue (registered)
    output wire                       enq_valid,       // enqueue a waiting request
    output wire [    SET_W+WAY_W-1:0] enq_line,        // logical queue: the line
    output wire [         ROB_W+11:0] enq_data,        // {idx, client, tag, write}
    output wire                       u_enq_now,       // U enqueues in the next cycle
    output wire [    SET_W+WAY_W-1:0] u_enq_line,      // line of that enqueue
    // parking
    output wire                       rty_push,        // park the request in U
    output wire                       rty_pop,         // the parked head was decided
    output wire                       rty_repark,      // the parked head stays parked
    output wire [  `OMR_CTX_OP_W-1:0] u_op,            // fields of the parked request
    output wire [                2:0] u_client,        // client
    output wire [     `OMR_TAG_W-1:0] u_tag,           // tag
    output wire [          ROB_W-1:0] u_idx,           // ROB entry
    // write-back table
    output wire                       wb_alloc,        // a dirty line is written back
    output wire [          QID_W-1:0] wb_alloc_qid,    // its qid
    output wire                       wb_waiter,       // a WAIT line waits on wb_match_idx
    output wire [           WB_W-1:0] wb_waiter_idx,   // write-back entry
    output wire [    SET_W+WAY_W-1:0] wb_waiter_line,  // waiting line
    // drain termination and write-back completion
    input  wire                       term_valid,      // a drained line leaves FILL
    input  wire [    SET_W+WAY_W-1:0] term_line,       // that line
    input  wire                       term_ok,         // 1: VALID, 0: INV (fill error)
    input  wire                       term_dirty,      // a drained WRITE made it dirty
    input  wire                       wbc_clr_valid,   // clear a write-back wait bit
    input  wire [    SET_W+WAY_W-1:0] wbc_clr_line,    // that line
    // restart requests to the arbiter
    output wire                       rs_req,          // a set may start a WAIT fill
    output wire [          QID_W-1:0] rs_qid,          // the set, in the low bits
    input  wire                       rs_grant,        // the restart was granted
    // events
    output wire                       ev_hit,          // READ/WRITE/INSTALL hit
    output wire                       ev_miss,         // READ/WRITE allocated a line
    output wire                       ev_merge,        // merged into a pending line
    output wire                       ev_evict,        // a valid line was replaced
    output wire                       ev_setwait,      // a miss waits for its set
    output wire                       ev_park,         // a request was parked
    output wire                       ev_wbwait,       // a miss waits for a write-back
    // INVAL decided (not parked): the qid leaves the broken-queue set
    output wire                       inv_done         // the qid is u_qid
);

  localparam WAYS = 1 << WAY_W;
  localparam SETS = 1 << SET_W;
  localparam LINES = SETS * WAYS;
  localparam LINE_W = SET_W + WAY_W;
  localparam TAG_W = QID_W - SET_W;
  localparam INFO_W = `OMR_CTX_INFO_W;
  localparam OP_W = `OMR_CTX_OP_W;
  // Request kinds from the arbitration stage
  localparam [1:0] KIND_RETRY = 2'd1;
  localparam [1:0] KIND_RESTART = 2'd2;
  // Line states
  localparam [1:0] ST_INV = 2'd0;
  localparam [1:0] ST_VALID = 2'd1;
  localparam [1:0] ST_WAIT = 2'd2;
  localparam [1:0] ST_FILL = 2'd3;
  // Debug information fields
  localparam INFO_VALID = 15;
  localparam INFO_DIRTY = 14;
  localparam INFO_PEND = 13;
  localparam [OP_W-1:0] OP_READ = `OMR_CTX_OP_READ;
  localparam [OP_W-1:0] OP_WRITE = `OMR_CTX_OP_WRITE;
  localparam [OP_W-1:0] OP_INSTALL = `OMR_CTX_OP_INSTALL;
  localparam [OP_W-1:0] OP_FLUSH = `OMR_CTX_OP_FLUSH;
  localparam [OP_W-1:0] OP_INVAL = `OMR_CTX_OP_INVAL;
  localparam [OP_W-1:0] OP_DBG = `OMR_CTX_OP_DBG_WAY;

  generate
    if (TAG_W < 1 || TAG_W > INFO_PEND) begin : g_bad_tag_w
      $error("omr_ctx_lookup: QID_W - SET_W must be 1 .. 13 (the debug owner field)");
    end
    if (WAY_W < 1 || SET_W < WAY_W) begin : g_bad_geom
      $error("omr_ctx_lookup: at least two ways and at least as many sets as ways");
    end
  endgenerate

  // ------------------------------------------------------------------------------------------
  // U-stage request registers
  // ------------------------------------------------------------------------------------------
  reg             u_valid_reg;
  reg [      1:0] u_kind_reg;
  reg [ OP_W-1:0] u_op_reg;
  reg [QID_W-1:0] u_qid_reg;
  reg [      2:0] u_client_reg;
  reg [      7:0] u_tag_reg;
  reg [ROB_W-1:0] u_idx_reg;

  always @(posedge clk) begin
    if (rst) begin
      u_valid_reg <= 1'b0;
    end else begin
      u_valid_reg <= a_valid;
    end
  end

  always @(posedge clk) begin
    if (a_valid) begin
      u_kind_reg   <= a_kind;
      u_op_reg     <= a_op;
      u_qid_reg    <= a_qid;
      u_client_reg <= a_client;
      u_tag_reg    <= a_tag;
      u_idx_reg    <= a_idx;
    end
  end

  wire             u_rs;
  wire             u_rty;
  wire             u_is_dbg;
  wire [SET_W-1:0] u_set;
  wire [TAG_W-1:0] u_qtag;
  wire             a_is_dbg;
  wire [SET_W-1:0] a_set;

  assign u_rs     = (u_kind_reg == KIND_RESTART);
  assign u_rty    = (u_kind_reg == KIND_RETRY);
  assign u_is_dbg = !u_rs && (u_op_reg == OP_DBG);
  // DBG_WAY addresses {set, way}; a restart carries its set in the low qid bits.
  assign u_set    = u_is_dbg ? u_qid_reg[WAY_W+:SET_W] : u_qid_reg[SET_W-1:0];
  assign u_qtag   = u_qid_reg[QID_W-1:SET_W];
  assign a_is_dbg = (a_kind != KIND_RESTART) && (a_op == OP_DBG);
  assign a_set    = a_is_dbg ? a_qid[WAY_W+:SET_W] : a_qid[SET_W-1:0];

  // ------------------------------------------------------------------------------------------
  // Tag RAM: read in A, written in U on allocation; the write of the cycle before is bypassed.
  // ------------------------------------------------------------------------------------------
  wire [WAYS*TAG_W-1:0] s_tag_flat;
  wire                  tag_wr;
  wire [     WAY_W-1:0] vic_way;

  omr_ctx_tag #(
      .SET_W(SET_W),
      .WAY_W(WAY_W),
      .TAG_W(TAG_W)
  ) u_tags (
      .clk       (clk),
      .rst       (rst),
      .rd_en     (a_valid),
      .rd_set    (a_set),
      .wr_en     (tag_wr),
      .u_set     (u_set),
      .wr_way    (vic_way),
      .wr_tag    (u_qtag),
      .s_tag_flat(s_tag_flat)
  );

  // ------------------------------------------------------------------------------------------
  // Line state flops, read for the set in U
  // ------------------------------------------------------------------------------------------
  wire [2*LINES-1:0] st_flat;
  wire [  LINES-1:0] dirty_flat;
  wire [  LINES-1:0] wbw_flat;
  wire [  LINES-1:0] ref_flat;

  wire [ 2*WAYS-1:0] s_st;
  wire [   WAYS-1:0] s_dirty;
  wire [   WAYS-1:0] s_wbw;
  wire [   WAYS-1:0] s_ref;

  assign s_st    = st_flat[{u_set, {(WAY_W+1) {1'b0}}}+:2*WAYS];
  assign s_dirty = dirty_flat[{u_set, {WAY_W{1'b0}}}+:WAYS];
  assign s_wbw   = wbw_flat[{u_set, {WAY_W{1'b0}}}+:WAYS];
  assign s_ref   = ref_flat[{u_set, {WAY_W{1'b0}}}+:WAYS];

  // ------------------------------------------------------------------------------------------
  // Tag compare and way selection
  // ------------------------------------------------------------------------------------------
  wire [ WAYS-1:0] v_hit;
  wire [ WAYS-1:0] v_pend;
  wire [ WAYS-1:0] v_inv;
  wire [ WAYS-1:0] v_fill;
  wire [ WAYS-1:0] v_start;
  wire [WAY_W-1:0] hit_way;
  wire [WAY_W-1:0] pend_way;
  wire [WAY_W-1:0] rs_way;
  wire [WAY_W-1:0] rs_ptr;
  wire             vic_found;

  omr_ctx_way #(
      .WAY_W(WAY_W),
      .TAG_W(TAG_W)
  ) u_way (
      .s_tag_flat(s_tag_flat),
      .s_st      (s_st),
      .s_wbw     (s_wbw),
      .s_ref     (s_ref),
      .set_lo    (u_set[WAY_W-1:0]),
      .u_qtag    (u_qtag),
      .rs_ptr    (rs_ptr),
      .v_hit     (v_hit),
      .v_pend    (v_pend),
      .v_inv     (v_inv),
      .v_fill    (v_fill),
      .v_start   (v_start),
      .hit_way   (hit_way),
      .pend_way  (pend_way),
      .vic_way   (vic_way),
      .vic_found (vic_found),
      .rs_way    (rs_way)
  );

  wire             any_hit;
  wire             any_pend;
  wire             fill_busy;
  wire             rs_ok;
  wire             vic_valid;
  wire             vic_dirty;
  wire             hit_dirty;
  wire [TAG_W-1:0] vic_tag;
  wire [TAG_W-1:0] rs_tag;

  assign any_hit   = |v_hit;
  assign any_pend  = |v_pend;
  assign fill_busy = |v_fill;
  assign rs_ok     = !fill_busy && (|v_start);
  assign vic_valid = !v_inv[vic_way];
  assign vic_dirty = vic_valid && s_dirty[vic_way];
  assign hit_dirty = s_dirty[hit_way];
  assign vic_tag   = s_tag_flat[vic_way*TAG_W+:TAG_W];
  assign rs_tag    = s_tag_flat[rs_way*TAG_W+:TAG_W];

  // Requests parked in this set get the next free way: a new request that would allocate in
  // the set parks behind them.
  wire set_held;
  assign set_held = park_busy;

  // ------------------------------------------------------------------------------------------
  // Decision
  // ------------------------------------------------------------------------------------------
  reg d_hit;
  reg d_merge;
  reg d_alloc_rw;
  reg d_alloc_inst;
  reg d_flush_dirty;
  reg d_inv;
  reg d_rsp;
  reg d_dbg;
  reg d_restart;
  reg d_park;
  reg d_park_noway;

  always @* begin
    d_hit         = 1'b0;
    d_merge       = 1'b0;
    d_alloc_rw    = 1'b0;
    d_alloc_inst  = 1'b0;
    d_flush_dirty = 1'b0;
    d_inv         = 1'b0;
    d_rsp         = 1'b0;
    d_dbg         = 1'b0;
    d_restart     = 1'b0;
    d_park        = 1'b0;
    d_park_noway  = 1'b0;
    if (u_valid_reg) begin
      if (u_rs) begin
        d_restart = rs_ok;
      end else if (u_is_dbg) begin
        d_dbg = 1'b1;
      end else if (park_match) begin
        // An older request of this qid is parked: keep the order behind it.
        d_park = 1'b1;
      end else begin
        case (u_op_reg)
          OP_READ, OP_WRITE: begin
            if (any_hit) begin
              d_hit = 1'b1;
            end else if (any_pend) begin
              d_merge = 1'b1;
            end else if (!vic_found || set_held) begin
              d_park       = 1'b1;
              d_park_noway = 1'b1;
            end else begin
              d_alloc_rw = 1'b1;
            end
          end
          OP_INSTALL: begin
            if (any_hit) begin
              d_hit = 1'b1;
            end else if (any_pend || wb_match || !vic_found || set_held) begin
              d_park       = 1'b1;
              d_park_noway = !any_pend && !wb_match;
            end else begin
              d_alloc_inst = 1'b1;
            end
          end
          OP_FLUSH: begin
            if (any_hit && hit_dirty) begin
              d_flush_dirty = 1'b1;
            end else if (any_hit) begin
              d_inv = 1'b1;
            end else if (any_pend || wb_match) begin
              d_park = 1'b1;
            end else begin
              d_rsp = 1'b1;
            end
          end
          OP_INVAL: begin
            if (any_hit) begin
              d_inv = 1'b1;
            end else if (any_pend) begin
              d_park = 1'b1;
            end else begin
              d_rsp = 1'b1;
            end
          end
          default: begin
            // Undefined operation codes get an empty response so that the client's reserved
            // response slot is returned.
            d_rsp = 1'b1;
          end
        endcase
      end
    end
  end

  wire u_write;
  wire u_install;
  wire alloc_wait;
  wire alloc_fill;
  wire vic_evict;
  wire park_any;

  assign u_write    = (u_op_reg == OP_WRITE);
  assign u_install  = (u_op_reg == OP_INSTALL);
  // A new miss waits if its qid's write-back has no write response yet (never a fill from
  // stale DRAM), if its set already has a fill in flight (one fill per set), or if a WAIT line
  // of the set may start (it goes first: restarts serve the set's WAIT lines in turn).
  assign alloc_wait = wb_match || fill_busy || (|v_start);
  assign alloc_fill = d_alloc_rw && !alloc_wait;
  assign vic_evict  = (d_alloc_rw || d_alloc_inst) && vic_dirty;
  // A dirty FLUSH writes back now and waits parked for the write response.
  assign park_any   = d_park || d_flush_dirty;

  // ------------------------------------------------------------------------------------------
  // Line, NRU and tag updates
  // ------------------------------------------------------------------------------------------
  reg              upd_en;
  reg  [WAY_W-1:0] upd_way;
  reg              upd_st_en;
  reg  [      1:0] upd_st;
  reg              upd_dirty_en;
  reg              upd_dirty;
  reg              upd_wbw_en;
  reg              upd_wbw;
  wire             ref_en;
  wire [ WAYS-1:0] ref_or;
  wire [ WAYS-1:0] ref_new;

  always @* begin
    upd_way = hit_way;
    if (d_alloc_rw || d_alloc_inst) begin
      upd_way = vic_way;
    end else if (d_restart) begin
      upd_way = rs_way;
    end
  end

  always @* begin
    upd_st_en = d_alloc_rw || d_alloc_inst || d_flush_dirty || d_inv || d_restart;
    upd_st    = ST_INV;
    if (d_alloc_rw) begin
      upd_st = alloc_wait ? ST_WAIT : ST_FILL;
    end else if (d_alloc_inst) begin
      upd_st = ST_VALID;
    end else if (d_restart) begin
      upd_st = ST_FILL;
    end
  end

  always @* begin
    upd_dirty_en = d_alloc_rw || d_alloc_inst || d_flush_dirty || d_inv ||
        (d_hit && (u_write || u_install));
    upd_dirty = d_alloc_inst || d_hit;
  end

  always @* begin
    upd_wbw_en = d_alloc_rw;
    upd_wbw    = wb_match;
    upd_en     = upd_st_en || upd_dirty_en || upd_wbw_en;
  end

  // NRU: mark the way used; once every way of the set is marked, keep only this one.
  assign ref_en  = d_hit || d_alloc_rw || d_alloc_inst;
  assign ref_or  = s_ref | ({{(WAYS - 1) {1'b0}}, 1'b1} << upd_way);
  assign ref_new = (&ref_or) ? ({{(WAYS - 1) {1'b0}}, 1'b1} << upd_way) : ref_or;

  assign tag_wr  = d_alloc_rw || d_alloc_inst;

  wire [LINE_W-1:0] upd_line;
  assign upd_line = {u_set, upd_way};

  omr_ctx_lines #(
      .QID_W(QID_W),
      .SET_W(SET_W),
      .WAY_W(WAY_W)
  ) u_lines (
      .clk          (clk),
      .rst          (rst),
      .u_set        (u_set),
      .upd_en       (upd_en),
      .upd_line     (upd_line),
      .upd_st_en    (upd_st_en),
      .upd_st       (upd_st),
      .upd_dirty_en (upd_dirty_en),
      .upd_dirty    (upd_dirty),
      .upd_wbw_en   (upd_wbw_en),
      .upd_wbw      (upd_wbw),
      .ref_en       (ref_en),
      .ref_new      (ref_new),
      .term_valid   (term_valid),
      .term_line    (term_line),
      .term_ok      (term_ok),
      .term_dirty   (term_dirty),
      .wbc_clr_valid(wbc_clr_valid),
      .wbc_clr_line (wbc_clr_line),
      .st_flat      (st_flat),
      .dirty_flat   (dirty_flat),
      .wbw_flat     (wbw_flat),
      .ref_flat     (ref_flat),
      .rs_start     (d_restart),
      .rs_way       (rs_way),
      .rs_ptr       (rs_ptr),
      .rs_req       (rs_req),
      .rs_qid       (rs_qid),
      .rs_grant     (rs_grant)
  );

  // ------------------------------------------------------------------------------------------
  // dmq enqueue, one cycle after the decision
  // ------------------------------------------------------------------------------------------
  reg               enq_valid_reg;
  reg  [LINE_W-1:0] enq_line_reg;
  reg  [ROB_W+11:0] enq_data_reg;
  wire              enq_now;
  wire [LINE_W-1:0] enq_now_line;

  assign enq_now      = d_merge || d_alloc_rw;
  assign enq_now_line = {u_set, d_merge ? pend_way : vic_way};

  always @(posedge clk) begin
    if (rst) begin
      enq_valid_reg <= 1'b0;
    end else begin
      enq_valid_reg <= enq_now;
    end
  end

  always @(posedge clk) begin
    if (enq_now) begin
      enq_line_reg <= enq_now_line;
      enq_data_reg <= {u_idx_reg, u_client_reg, u_tag_reg, u_write};
    end
  end

  assign enq_valid  = enq_valid_reg;
  assign enq_line   = enq_line_reg;
  assign enq_data   = enq_data_reg;
  assign u_enq_now  = enq_now;
  assign u_enq_line = enq_now_line;

  // ------------------------------------------------------------------------------------------
  // Hit FIFO entry
  // ------------------------------------------------------------------------------------------
  reg [INFO_W-1:0] dbg_info;
  always @* begin
    dbg_info             = {INFO_W{1'b0}};
    dbg_info[TAG_W-1:0]  = s_tag_flat[u_qid_reg[WAY_W-1:0]*TAG_W+:TAG_W];
    dbg_info[INFO_VALID] = (s_st[2*u_qid_reg[WAY_W-1:0]+:2] == ST_VALID);
    dbg_info[INFO_DIRTY] = s_dirty[u_qid_reg[WAY_W-1:0]];
    dbg_info[INFO_PEND]  = s_st[2*u_qid_reg[WAY_W-1:0]+1];
  end

  assign hq_push = d_hit || d_alloc_inst || d_flush_dirty || d_inv || d_rsp || d_dbg ||
      d_restart || (d_alloc_rw && (vic_dirty || !alloc_wait));
  assign hq_rd = (d_hit && !u_install) || d_dbg || vic_evict || d_flush_dirty;
  assign hq_wr = (d_hit && (u_write || u_install)) || d_alloc_inst;
  assign hq_pay = hq_wr;
  assign hq_mask = d_hit && u_write;
  assign hq_evict = vic_evict || d_flush_dirty;
  assign hq_fill = alloc_fill || d_restart;
  assign hq_rsp = d_hit || d_alloc_inst || d_inv || d_rsp || d_dbg;
  assign hq_rsp_line = d_hit || d_alloc_inst || d_dbg;
  assign hq_free = d_hit || d_alloc_inst || d_inv || d_rsp;
  assign hq_dbg = d_dbg;
  assign hq_set = u_set;
  assign hq_way = d_dbg ? u_qid_reg[WAY_W-1:0] : upd_way;
  assign hq_qid = d_restart ? {rs_tag, u_set} : u_qid_reg;
  assign hq_vqid = d_flush_dirty ? u_qid_reg : {vic_tag, u_set};
  assign hq_client = u_client_reg;
  assign hq_tag = u_tag_reg;
  assign hq_idx = u_idx_reg;
  assign hq_info = d_dbg ? dbg_info : {INFO_W{1'b0}};

  // ------------------------------------------------------------------------------------------
  // Parking, write-back table and events
  // ------------------------------------------------------------------------------------------
  assign u_valid = u_valid_reg;
  assign u_qid = u_qid_reg;
  assign u_from_rty = u_valid_reg && u_rty;
  assign rty_push = park_any && !u_rty;
  assign rty_repark = park_any && u_rty;
  assign rty_pop = u_valid_reg && u_rty && !park_any;
  assign u_op = u_op_reg;
  assign u_client = u_client_reg;
  assign u_tag = u_tag_reg;
  assign u_idx = u_idx_reg;

  assign wb_alloc = vic_evict || d_flush_dirty;
  assign wb_alloc_qid = hq_vqid;
  assign wb_waiter = d_alloc_rw && wb_match;
  assign wb_waiter_idx = wb_match_idx;
  assign wb_waiter_line = {u_set, vic_way};

  assign ev_hit = d_hit;
  assign ev_miss = d_alloc_rw;
  assign ev_merge = d_merge;
  assign ev_evict = (d_alloc_rw || d_alloc_inst) && vic_valid;
  assign ev_setwait = (d_alloc_rw && alloc_wait && !wb_match) || d_park_noway;
  assign ev_park = park_any;
  assign ev_wbwait = d_alloc_rw && wb_match;
  assign inv_done = (d_inv || d_rsp) && !u_rs && !u_is_dbg && (u_op_reg == OP_INVAL);

endmodule
