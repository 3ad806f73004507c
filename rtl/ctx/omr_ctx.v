// omr_ctx: non-blocking QP context cache (Unit interfaces chapter, section Context cache).
// Function: six client ports share one lookup per cycle (omr_ctx_arb). A lookup
//   (omr_ctx_lookup) hits, merges into the line's logical queue in omr_dmq, allocates a victim
//   and fills it by DMA read (omr_ctx_fill; one fill per set, dirty victims written back by
//   omr_ctx_wb), or parks in its set's queue (omr_ctx_park). Hits and drained requests of a
//   filled line execute in omr_ctx_exec; the ROB (omr_ctx_rob) holds every request in flight.
//   Responses for one qid leave in request order; different qids overtake.
// Latency: a hit is answered 4 cycles after its request is accepted (response valid in cycle
//   t+4 for acceptance in cycle t) when the execute stage is free.
// Handshakes: s_*_req valid/ready (ready may depend on valid); m_*_rsp without ready, the
//   client having reserved space, with the line on the shared m_rsp_data; DMA read and write clients valid/ready, write completion
//   without ready; m_err_* one-cycle reports without ready; ev_pulse one-cycle events.
// Events (ev_pulse bits): 0 hit, 1 miss, 2 merge, 3 evict, 4 write-back, 5 set-conflict wait,
//   6 fill error, 7 write-back error, 8 debug read, 9 park, 10 write-back wait, 11 fill of a
//   broken queue (omr_ctx_brk: a failed write-back's queue answers fill errors until INVAL),
//   12-15 zero.
// Reset: every control state is reset and every line is invalid; client requests other than
//   DBG_WAY wait until the ROB free lists and omr_dmq have finished their reset sweeps.
`include "omr_defs.vh"

module omr_ctx #(
    parameter QID_W       = 15,
    parameter CTX_ENTRIES = 512,
    parameter CTX_WAYS    = 4,
    parameter CTX_ROB     = 256,
    parameter DATA_W      = 512,
    parameter BRK_N       = 0
) (
    input  wire                       clk,               // core clock
    input  wire                       rst,               // synchronous reset, active high
    // response line, shared by the six clients' responses (valid with m_*_rsp_valid)
    output wire [`OMR_CTX_LINE_W-1:0] m_rsp_data,        // line
    // client seg (segmenter)
    input  wire                       s_seg_req_valid,   // request valid
    output wire                       s_seg_req_ready,   // request accepted
    input  wire [          QID_W-1:0] s_seg_req_qid,     // qid (DBG_WAY: {set, way})
    input  wire [  `OMR_CTX_OP_W-1:0] s_seg_req_op,      // OMR_CTX_OP_*
    input  wire [     `OMR_TAG_W-1:0] s_seg_req_tag,     // client tag
    input  wire [`OMR_CTX_LINE_W-1:0] s_seg_req_wdata,   // write data
    input  wire [`OMR_CTX_MASK_W-1:0] s_seg_req_wmask,   // byte mask (WRITE)
    output wire                       m_seg_rsp_valid,   // response (no ready)
    output wire [     `OMR_TAG_W-1:0] m_seg_rsp_tag,     // tag of the request
    output wire                       m_seg_rsp_err,     // fill error
    output wire [`OMR_CTX_INFO_W-1:0] m_seg_rsp_info,    // DBG_WAY information
    // client resp (responder)
    input  wire                       s_resp_req_valid,  // request valid
    output wire                       s_resp_req_ready,  // request accepted
    input  wire [          QID_W-1:0] s_resp_req_qid,    // qid (DBG_WAY: {set, way})
    input  wire [  `OMR_CTX_OP_W-1:0] s_resp_req_op,     // OMR_CTX_OP_*
    input  wire [     `OMR_TAG_W-1:0] s_resp_req_tag,    // client tag
    input  wire [`OMR_CTX_LINE_W-1:0] s_resp_req_wdata,  // write data
    input  wire [`OMR_CTX_MASK_W-1:0] s_resp_req_wmask,  // byte mask (WRITE)
    output wire                       m_resp_rsp_valid,  // response (no ready)
    output wire [     `OMR_TAG_W-1:0] m_resp_rsp_tag,    // tag of the request
    output wire                       m_resp_rsp_err,    // fill error
    output wire [`OMR_CTX_INFO_W-1:0] m_resp_rsp_info,   // DBG_WAY information
    // client retx (requester RX)
    input  wire                       s_retx_req_valid,  // request valid
    output wire                       s_retx_req_ready,  // request accepted
    input  wire [          QID_W-1:0] s_retx_req_qid,    // qid (DBG_WAY: {set, way})
    input  wire [  `OMR_CTX_OP_W-1:0] s_retx_req_op,     // OMR_CTX_OP_*
    input  wire [     `OMR_TAG_W-1:0] s_retx_req_tag,    // client tag
    input  wire [`OMR_CTX_LINE_W-1:0] s_retx_req_wdata,  // write data
    input  wire [`OMR_CTX_MASK_W-1:0] s_retx_req_wmask,  // byte mask (WRITE)
    output wire                       m_retx_rsp_valid,  // response (no ready)
    output wire [     `OMR_TAG_W-1:0] m_retx_rsp_tag,    // tag of the request
    output wire                       m_retx_rsp_err,    // fill error
    output wire [`OMR_CTX_INFO_W-1:0] m_retx_rsp_info,   // DBG_WAY information
    // client cq (completion and error controller)
    input  wire                       s_cq_req_valid,    // request valid
    output wire                       s_cq_req_ready,    // request accepted
    input  wire [          QID_W-1:0] s_cq_req_qid,      // qid (DBG_WAY: {set, way})
    input  wire [  `OMR_CTX_OP_W-1:0] s_cq_req_op,       // OMR_CTX_OP_*
    input  wire [     `OMR_TAG_W-1:0] s_cq_req_tag,      // client tag
    input  wire [`OMR_CTX_LINE_W-1:0] s_cq_req_wdata,    // write data
    input  wire [`OMR_CTX_MASK_W-1:0] s_cq_req_wmask,    // byte mask (WRITE)
    output wire                       m_cq_rsp_valid,    // response (no ready)
    output wire [     `OMR_TAG_W-1:0] m_cq_rsp_tag,      // tag of the request
    output wire                       m_cq_rsp_err,      // fill error
    output wire [`OMR_CTX_INFO_W-1:0] m_cq_rsp_info,     // DBG_WAY information
    // client csr (firmware commands)
    input  wire                       s_csr_req_valid,   // request valid
    output wire                       s_csr_req_ready,   // request accepted
    input  wire [          QID_W-1:0] s_csr_req_qid,     // qid (DBG_WAY: {set, way})
    input  wire [  `OMR_CTX_OP_W-1:0] s_csr_req_op,      // OMR_CTX_OP_*
    input  wire [     `OMR_TAG_W-1:0] s_csr_req_tag,     // client tag
    input  wire [`OMR_CTX_LINE_W-1:0] s_csr_req_wdata,   // write data
    input  wire [`OMR_CTX_MASK_W-1:0] s_csr_req_wmask,   // byte mask (WRITE)
    output wire                       m_csr_rsp_valid,   // response (no ready)
    output wire [     `OMR_TAG_W-1:0] m_csr_rsp_tag,     // tag of the request
    output wire                       m_csr_rsp_err,     // fill error
    output wire [`OMR_CTX_INFO_W-1:0] m_csr_rsp_info,    // DBG_WAY information
    // client dbg (debug window)
    input  wire                       s_dbg_req_valid,   // request valid
    output wire                       s_dbg_req_ready,   // request accepted
    input  wire [          QID_W-1:0] s_dbg_req_qid,     // qid (DBG_WAY: {set, way})
    input  wire [  `OMR_CTX_OP_W-1:0] s_dbg_req_op,      // OMR_CTX_OP_*
    input  wire [     `OMR_TAG_W-1:0] s_dbg_req_tag,     // client tag
    input  wire [`OMR_CTX_LINE_W-1:0] s_dbg_req_wdata,   // write data
    input  wire [`OMR_CTX_MASK_W-1:0] s_dbg_req_wmask,   // byte mask (WRITE)
    output wire                       m_dbg_rsp_valid,   // response (no ready)
    output wire [     `OMR_TAG_W-1:0] m_dbg_rsp_tag,     // tag of the request
    output wire                       m_dbg_rsp_err,     // fill error
    output wire [`OMR_CTX_INFO_W-1:0] m_dbg_rsp_info,    // DBG_WAY information
    // DMA read client (context)
    output wire                       m_dma_rd_valid,    // read request
    input  wire                       m_dma_rd_ready,    // accepted
    output wire [    `OMR_ADDR_W-1:0] m_dma_rd_addr,     // cfg_ctx_base + qid*128
    output wire [ `OMR_DMA_LEN_W-1:0] m_dma_rd_len,      // 128
    output wire [     `OMR_TAG_W-1:0] m_dma_rd_tag,      // set of the line
    input  wire                       s_dma_rd_valid,    // read data beat
    output wire                       s_dma_rd_ready,    // taken
    input  wire [         DATA_W-1:0] s_dma_rd_data,     // beat, packed from lane 0
    input  wire [     `OMR_TAG_W-1:0] s_dma_rd_tag,      // tag of the request
    input  wire                       s_dma_rd_last,     // last beat of the request
    input  wire                       s_dma_rd_err,      // SLVERR or DECERR
    // DMA write client (context write-back)
    output wire                       m_dma_wr_valid,    // write request
    input  wire                       m_dma_wr_ready,    // accepted
    output wire [    `OMR_ADDR_W-1:0] m_dma_wr_addr,     // cfg_ctx_base + qid*128
    output wire [ `OMR_DMA_LEN_W-1:0] m_dma_wr_len,      // 128
    output wire [     `OMR_TAG_W-1:0] m_dma_wr_tag,      // write-back table entry
    output wire                       m_dma_wrd_valid,   // write data beat
    input  wire                       m_dma_wrd_ready,   // accepted
    output wire [         DATA_W-1:0] m_dma_wrd_data,    // beat, packed from lane 0
    output wire                       m_dma_wrd_last,    // last beat of the line
    input  wire                       s_dma_wrc_valid,   // write completion (no ready)
    input  wire [     `OMR_TAG_W-1:0] s_dma_wrc_tag,     // tag of the write
    input  wire                       s_dma_wrc_err,     // SLVERR or DECERR
    // configuration and status
    input  wire [    `OMR_ADDR_W-1:0] cfg_ctx_base,      // context table base address
    output wire                       m_err_valid,       // error report (no ready)
    output wire [          QID_W-1:0] m_err_qid,         // its qid
    output wire [                3:0] m_err_code,        // OMR_ERR_CTX_FILL or _WB, low bits
    output wire [      `OMR_EV_W-1:0] ev_pulse,          // events, bit order above
    // broken-queue set status
    output wire [                5:0] brk_cnt,           // queues in the set
    output wire                       brk_ovf            // a write-back error found it full
);

  localparam SETS = CTX_ENTRIES / CTX_WAYS;
  localparam SET_W = $clog2(SETS);
  localparam WAY_W = $clog2(CTX_WAYS);
  localparam LINE_IDX_W = SET_W + WAY_W;
  localparam ROB_W = $clog2(CTX_ROB);
  localparam OP_W = `OMR_CTX_OP_W;
  localparam TAG8_W = `OMR_TAG_W;
  localparam LINE_W = `OMR_CTX_LINE_W;
  localparam MASK_W = `OMR_CTX_MASK_W;
  localparam EV_W = `OMR_EV_W;
  localparam ENQ_W = ROB_W + 12;
  // Internal sizes: hit FIFO, write-back buffer and table, miss and drain FIFOs.
  localparam HQ_DEPTH = 4;
  localparam WBQ_D = 2;
  localparam WB_W = (CTX_ROB >= 128) ? 5 : 3;
  // Parked qids tracked per set before the set parks every request (one per way).
  localparam PARK_PQ = CTX_WAYS;
  localparam MF_D = 4;
  localparam DF_D = 6;
  localparam DMQ_RES = 4;
  localparam [2:0] CL_SEG = 3'd0;
  localparam [2:0] CL_RESP = 3'd1;
  localparam [2:0] CL_RETX = 3'd2;
  localparam [2:0] CL_CQ = 3'd3;
  localparam [2:0] CL_CSR = 3'd4;
  localparam [2:0] CL_DBG = 3'd5;
  localparam [`OMR_ERR_W-1:0] ERR_FILL = `OMR_ERR_CTX_FILL;
  localparam [`OMR_ERR_W-1:0] ERR_WB = `OMR_ERR_CTX_WB;
  // Event bits
  localparam EV_HIT = 0;
  localparam EV_MISS = 1;
  localparam EV_MERGE = 2;
  localparam EV_EVICT = 3;
  localparam EV_WB = 4;
  localparam EV_SETWAIT = 5;
  localparam EV_FILL_ERR = 6;
  localparam EV_WB_ERR = 7;
  localparam EV_DBG = 8;
  localparam EV_PARK = 9;
  localparam EV_WBWAIT = 10;
  localparam EV_BRK_FILL = 11;
  localparam BRK_CNT_W = (BRK_N > 0) ? $clog2(BRK_N + 1) : 1;

  generate
    if (BRK_N < 0 || BRK_N > 32) begin : g_bad_brk_n
      $error("omr_ctx: BRK_N must be 0 .. 32");
    end
    if (CTX_WAYS < 2 || (1 << WAY_W) != CTX_WAYS || CTX_WAYS > 8) begin : g_bad_ways
      $error("omr_ctx: CTX_WAYS must be a power of two, 2 .. 8");
    end
    if (SETS < 2 || (1 << SET_W) != SETS || SETS * CTX_WAYS != CTX_ENTRIES) begin : g_bad_entries
      $error("omr_ctx: CTX_ENTRIES / CTX_WAYS must be a power of two, at least 2");
    end
    if (CTX_ROB < 8 || (1 << ROB_W) != CTX_ROB || CTX_ROB > 1024) begin : g_bad_rob
      $error("omr_ctx: CTX_ROB must be a power of two, 8 .. 1024");
    end
    if (DATA_W < 64 || DATA_W > 512 || (1 << $clog2(DATA_W)) != DATA_W) begin : g_bad_data_w
      $error("omr_ctx: DATA_W must be a power of two, 64 .. 512");
    end
    if (QID_W <= SET_W || QID_W - SET_W > 13 || QID_W + 7 > `OMR_ADDR_W) begin : g_bad_qid_w
      $error("omr_ctx: QID_W must exceed the set index by 1 .. 13 bits");
    end
  endgenerate

  // ------------------------------------------------------------------------------------------
  // Client ports
  // ------------------------------------------------------------------------------------------
  wire [                5:0] cl_valid;
  wire [                5:0] cl_ready;
  wire [        6*QID_W-1:0] cl_qid;
  wire [         6*OP_W-1:0] cl_op;
  wire [       6*TAG8_W-1:0] cl_tag;
  wire [       6*LINE_W-1:0] cl_wdata;
  wire [       6*MASK_W-1:0] cl_wmask;
  wire                       rsp_valid;
  wire [                2:0] rsp_client;
  wire [         TAG8_W-1:0] rsp_tag;
  wire [         LINE_W-1:0] rsp_data;
  wire                       rsp_err;
  wire [`OMR_CTX_INFO_W-1:0] rsp_info;

  assign cl_valid = {
    s_dbg_req_valid,
    s_csr_req_valid,
    s_cq_req_valid,
    s_retx_req_valid,
    s_resp_req_valid,
    s_seg_req_valid
  };
  assign cl_qid = {
    s_dbg_req_qid, s_csr_req_qid, s_cq_req_qid, s_retx_req_qid, s_resp_req_qid, s_seg_req_qid
  };
  assign cl_op = {
    s_dbg_req_op, s_csr_req_op, s_cq_req_op, s_retx_req_op, s_resp_req_op, s_seg_req_op
  };
  assign cl_tag = {
    s_dbg_req_tag, s_csr_req_tag, s_cq_req_tag, s_retx_req_tag, s_resp_req_tag, s_seg_req_tag
  };
  assign cl_wdata = {
    s_dbg_req_wdata,
    s_csr_req_wdata,
    s_cq_req_wdata,
    s_retx_req_wdata,
    s_resp_req_wdata,
    s_seg_req_wdata
  };
  assign cl_wmask = {
    s_dbg_req_wmask,
    s_csr_req_wmask,
    s_cq_req_wmask,
    s_retx_req_wmask,
    s_resp_req_wmask,
    s_seg_req_wmask
  };
  assign s_seg_req_ready = cl_ready[CL_SEG];
  assign s_resp_req_ready = cl_ready[CL_RESP];
  assign s_retx_req_ready = cl_ready[CL_RETX];
  assign s_cq_req_ready = cl_ready[CL_CQ];
  assign s_csr_req_ready = cl_ready[CL_CSR];
  assign s_dbg_req_ready = cl_ready[CL_DBG];
  // One response register drives every client: a client takes the line when its valid is high.
  assign m_rsp_data = rsp_data;
  assign m_seg_rsp_valid = rsp_valid && (rsp_client == CL_SEG);
  assign m_seg_rsp_tag = rsp_tag;
  assign m_seg_rsp_err = rsp_err;
  assign m_seg_rsp_info = rsp_info;
  assign m_resp_rsp_valid = rsp_valid && (rsp_client == CL_RESP);
  assign m_resp_rsp_tag = rsp_tag;
  assign m_resp_rsp_err = rsp_err;
  assign m_resp_rsp_info = rsp_info;
  assign m_retx_rsp_valid = rsp_valid && (rsp_client == CL_RETX);
  assign m_retx_rsp_tag = rsp_tag;
  assign m_retx_rsp_err = rsp_err;
  assign m_retx_rsp_info = rsp_info;
  assign m_cq_rsp_valid = rsp_valid && (rsp_client == CL_CQ);
  assign m_cq_rsp_tag = rsp_tag;
  assign m_cq_rsp_err = rsp_err;
  assign m_cq_rsp_info = rsp_info;
  assign m_csr_rsp_valid = rsp_valid && (rsp_client == CL_CSR);
  assign m_csr_rsp_tag = rsp_tag;
  assign m_csr_rsp_err = rsp_err;
  assign m_csr_rsp_info = rsp_info;
  assign m_dbg_rsp_valid = rsp_valid && (rsp_client == CL_DBG);
  assign m_dbg_rsp_tag = rsp_tag;
  assign m_dbg_rsp_err = rsp_err;
  assign m_dbg_rsp_info = rsp_info;

  // ------------------------------------------------------------------------------------------
  // Internal nets
  // ------------------------------------------------------------------------------------------
  // arbitration stage
  wire                          a_valid;
  wire [                   1:0] a_kind;
  wire [              OP_W-1:0] a_op;
  wire [             QID_W-1:0] a_qid;
  wire [                   2:0] a_client;
  wire [            TAG8_W-1:0] a_tag;
  wire [             ROB_W-1:0] a_idx;
  wire                          a_rob_alloc;
  wire                          a_rob_wr;
  wire [            LINE_W-1:0] a_wdata;
  wire [            MASK_W-1:0] a_wmask;
  wire                          hq_ok;
  wire                          wb_ok;
  wire                          rty_ok;
  wire                          rob_ok;
  wire [             ROB_W-1:0] rob_alloc_idx;
  // parking
  wire                          rty_req;
  wire [             QID_W-1:0] rty_qid;
  wire [              OP_W-1:0] rty_op;
  wire [                   2:0] rty_client;
  wire [            TAG8_W-1:0] rty_tag;
  wire [             ROB_W-1:0] rty_idx;
  wire                          rty_grant;
  wire                          park_match;
  wire                          park_busy;
  wire                          rty_push;
  wire                          rty_pop;
  wire                          rty_repark;
  wire                          park_init_done;
  // restart
  wire                          rs_req;
  wire [             QID_W-1:0] rs_qid;
  wire                          rs_grant;
  // lookup stage
  wire                          u_valid;
  wire [             QID_W-1:0] u_qid;
  wire                          u_from_rty;
  wire [              OP_W-1:0] u_op;
  wire [                   2:0] u_client;
  wire [            TAG8_W-1:0] u_tag;
  wire [             ROB_W-1:0] u_idx;
  wire                          hq_push;
  wire                          hq_rd;
  wire                          hq_wr;
  wire                          hq_pay;
  wire                          hq_mask;
  wire                          hq_evict;
  wire                          hq_fill;
  wire                          hq_rsp;
  wire                          hq_rsp_line;
  wire                          hq_free;
  wire                          hq_dbg;
  wire [             SET_W-1:0] hq_set;
  wire [             WAY_W-1:0] hq_way;
  wire [             QID_W-1:0] hq_qid;
  wire [             QID_W-1:0] hq_vqid;
  wire [                   2:0] hq_client;
  wire [            TAG8_W-1:0] hq_tag;
  wire [             ROB_W-1:0] hq_idx;
  wire [   `OMR_CTX_INFO_W-1:0] hq_info;
  wire [$clog2(HQ_DEPTH+1)-1:0] hq_count;
  wire                          enq_valid;
  wire [        LINE_IDX_W-1:0] enq_line;
  wire [             ENQ_W-1:0] enq_data;
  wire                          u_enq_now;
  wire [        LINE_IDX_W-1:0] u_enq_line;
  // write-back
  wire                          wb_match;
  wire [              WB_W-1:0] wb_match_idx;
  wire                          wb_alloc;
  wire [             QID_W-1:0] wb_alloc_qid;
  wire                          wb_waiter;
  wire [              WB_W-1:0] wb_waiter_idx;
  wire [        LINE_IDX_W-1:0] wb_waiter_line;
  wire [                WB_W:0] wb_free;
  wire                          wbq_push;
  wire [       `OMR_ADDR_W-1:0] wbq_addr;
  wire [            LINE_W-1:0] wbq_line;
  wire [   $clog2(WBQ_D+1)-1:0] wbq_count;
  wire                          wbc_clr_valid;
  wire [        LINE_IDX_W-1:0] wbc_clr_line;
  wire                          werr_valid;
  wire [             QID_W-1:0] werr_qid;
  // fill and drain
  wire                          mf_push;
  wire [       `OMR_ADDR_W-1:0] mf_addr;
  wire [             QID_W-1:0] mf_qid;
  wire [             WAY_W-1:0] mf_way;
  wire [    $clog2(MF_D+1)-1:0] mf_count;
  wire                          df_valid;
  wire                          df_ready;
  wire [             ROB_W-1:0] df_idx;
  wire [                   2:0] df_client;
  wire [            TAG8_W-1:0] df_tag;
  wire                          df_write;
  wire                          drn_load;
  wire [            LINE_W-1:0] asm_line;
  wire                          drn_err;
  wire                          fin_req;
  wire [             SET_W-1:0] fin_set;
  wire [             WAY_W-1:0] fin_way;
  wire                          fin_done;
  wire                          drn_dirty;
  wire                          term_valid;
  wire [        LINE_IDX_W-1:0] term_line;
  wire                          term_ok;
  wire                          term_dirty;
  wire                          inv_done;
  wire [             QID_W-1:0] brk_qid;
  wire                          brk_hit;
  wire                          brk_fill;
  wire [         BRK_CNT_W-1:0] brk_count;
  wire                          ferr_valid;
  wire [             QID_W-1:0] ferr_qid;
  // dmq
  wire                          deq_valid;
  wire                          deq_ready;
  wire [        LINE_IDX_W-1:0] deq_line;
  wire                          m_deq_valid;
  wire [             ENQ_W-1:0] m_deq_data;
  wire                          m_deq_empty;
  wire [ $clog2(CTX_ROB+1)-1:0] dmq_free;
  wire                          dmq_init_done;
  // ROB
  wire                          rob_rd_en;
  wire [             ROB_W-1:0] rob_rd_idx;
  wire [            LINE_W-1:0] rob_wdata;
  wire [            MASK_W-1:0] rob_wmask;
  wire                          rob_free_en;
  wire [             ROB_W-1:0] rob_free_idx;
  // events
  wire                          ev_hit;
  wire                          ev_miss;
  wire                          ev_merge;
  wire                          ev_evict;
  wire                          ev_setwait;
  wire                          ev_park;
  wire                          ev_wbwait;
  wire                          ev_wb;
  wire                          ev_wb_err;
  wire                          ev_dbg;

  // The lookup stage takes at most one hit FIFO entry, one write-back entry and one dmq slot
  // per request; a granted request reaches it one cycle later, so each
  // resource must have room for two (dmq: for the request in U and the enqueue register too).
  // The dmq takes nothing until its reset sweep is done.
  assign hq_ok  = (hq_count <= HQ_DEPTH[$clog2(HQ_DEPTH+1)-1:0] - 2'd2);
  assign wb_ok  = (wb_free >= 2) && (dmq_free >= DMQ_RES) && dmq_init_done;
  // Parking has a slot for every ROB entry: it needs only its reset sweep.
  assign rty_ok = park_init_done;

  // ------------------------------------------------------------------------------------------
  // Submodules
  // ------------------------------------------------------------------------------------------
  omr_ctx_arb #(
      .QID_W(QID_W),
      .ROB_W(ROB_W)
  ) u_arb (
      .clk        (clk),
      .rst        (rst),
      .cl_valid   (cl_valid),
      .cl_ready   (cl_ready),
      .cl_qid     (cl_qid),
      .cl_op      (cl_op),
      .cl_tag     (cl_tag),
      .cl_wdata   (cl_wdata),
      .cl_wmask   (cl_wmask),
      .rty_req    (rty_req),
      .rty_qid    (rty_qid),
      .rty_op     (rty_op),
      .rty_client (rty_client),
      .rty_tag    (rty_tag),
      .rty_idx    (rty_idx),
      .rty_grant  (rty_grant),
      .rs_req     (rs_req),
      .rs_qid     (rs_qid),
      .rs_grant   (rs_grant),
      .hq_ok      (hq_ok),
      .wb_ok      (wb_ok),
      .rty_ok     (rty_ok),
      .rob_ok     (rob_ok),
      .rob_idx    (rob_alloc_idx),
      .a_valid    (a_valid),
      .a_kind     (a_kind),
      .a_op       (a_op),
      .a_qid      (a_qid),
      .a_client   (a_client),
      .a_tag      (a_tag),
      .a_idx      (a_idx),
      .a_rob_alloc(a_rob_alloc),
      .a_rob_wr   (a_rob_wr),
      .a_wdata    (a_wdata),
      .a_wmask    (a_wmask)
  );

  omr_ctx_rob #(
      .ROB_W(ROB_W)
  ) u_rob (
      .clk        (clk),
      .rst        (rst),
      .alloc_ok   (rob_ok),
      .alloc_en   (a_rob_alloc),
      .alloc_wr   (a_rob_wr),
      .alloc_wdata(a_wdata),
      .alloc_wmask(a_wmask),
      .alloc_idx  (rob_alloc_idx),
      .rd_en      (rob_rd_en),
      .rd_idx     (rob_rd_idx),
      .rd_wdata   (rob_wdata),
      .rd_wmask   (rob_wmask),
      .free_en    (rob_free_en),
      .free_idx   (rob_free_idx)
  );

  omr_ctx_lookup #(
      .QID_W(QID_W),
      .SET_W(SET_W),
      .WAY_W(WAY_W),
      .ROB_W(ROB_W),
      .WB_W (WB_W)
  ) u_lookup (
      .clk           (clk),
      .rst           (rst),
      .a_valid       (a_valid),
      .a_kind        (a_kind),
      .a_op          (a_op),
      .a_qid         (a_qid),
      .a_client      (a_client),
      .a_tag         (a_tag),
      .a_idx         (a_idx),
      .u_valid       (u_valid),
      .u_qid         (u_qid),
      .u_from_rty    (u_from_rty),
      .wb_match      (wb_match),
      .wb_match_idx  (wb_match_idx),
      .park_match    (park_match),
      .park_busy     (park_busy),
      .hq_push       (hq_push),
      .hq_rd         (hq_rd),
      .hq_wr         (hq_wr),
      .hq_pay        (hq_pay),
      .hq_mask       (hq_mask),
      .hq_evict      (hq_evict),
      .hq_fill       (hq_fill),
      .hq_rsp        (hq_rsp),
      .hq_rsp_line   (hq_rsp_line),
      .hq_free       (hq_free),
      .hq_dbg        (hq_dbg),
      .hq_set        (hq_set),
      .hq_way        (hq_way),
      .hq_qid        (hq_qid),
      .hq_vqid       (hq_vqid),
      .hq_client     (hq_client),
      .hq_tag        (hq_tag),
      .hq_idx        (hq_idx),
      .hq_info       (hq_info),
      .enq_valid     (enq_valid),
      .enq_line      (enq_line),
      .enq_data      (enq_data),
      .u_enq_now     (u_enq_now),
      .u_enq_line    (u_enq_line),
      .rty_push      (rty_push),
      .rty_pop       (rty_pop),
      .rty_repark    (rty_repark),
      .u_op          (u_op),
      .u_client      (u_client),
      .u_tag         (u_tag),
      .u_idx         (u_idx),
      .wb_alloc      (wb_alloc),
      .wb_alloc_qid  (wb_alloc_qid),
      .wb_waiter     (wb_waiter),
      .wb_waiter_idx (wb_waiter_idx),
      .wb_waiter_line(wb_waiter_line),
      .term_valid    (term_valid),
      .term_line     (term_line),
      .term_ok       (term_ok),
      .term_dirty    (term_dirty),
      .wbc_clr_valid (wbc_clr_valid),
      .wbc_clr_line  (wbc_clr_line),
      .rs_req        (rs_req),
      .rs_qid        (rs_qid),
      .rs_grant      (rs_grant),
      .ev_hit        (ev_hit),
      .ev_miss       (ev_miss),
      .ev_merge      (ev_merge),
      .ev_evict      (ev_evict),
      .ev_setwait    (ev_setwait),
      .ev_park       (ev_park),
      .ev_wbwait     (ev_wbwait),
      .inv_done      (inv_done)
  );

  // Parked requests, one logical queue per set. The write completion names its qid in
  // werr_qid whether or not it failed.
  omr_ctx_park #(
      .QID_W(QID_W),
      .SET_W(SET_W),
      .ROB_W(ROB_W),
      .PQ   (PARK_PQ)
  ) u_park (
      .clk        (clk),
      .rst        (rst),
      .a_valid    (a_valid),
      .a_set      (a_qid[SET_W-1:0]),
      .u_valid    (u_valid),
      .u_qid      (u_qid),
      .u_is_head  (u_from_rty),
      .match      (park_match),
      .busy       (park_busy),
      .push       (rty_push),
      .pop        (rty_pop),
      .repark     (rty_repark),
      .in_op      (u_op),
      .in_client  (u_client),
      .in_tag     (u_tag),
      .in_idx     (u_idx),
      .term_valid (term_valid),
      .term_set   (term_line[LINE_IDX_W-1:WAY_W]),
      .wbc_valid  (s_dma_wrc_valid),
      .wbc_set    (werr_qid[SET_W-1:0]),
      .head_req   (rty_req),
      .head_qid   (rty_qid),
      .head_op    (rty_op),
      .head_client(rty_client),
      .head_tag   (rty_tag),
      .head_idx   (rty_idx),
      .head_grant (rty_grant),
      .init_done  (park_init_done)
  );

  omr_ctx_exec #(
      .QID_W   (QID_W),
      .SET_W   (SET_W),
      .WAY_W   (WAY_W),
      .ROB_W   (ROB_W),
      .HQ_DEPTH(HQ_DEPTH),
      .WBQ_D   (WBQ_D),
      .MF_D    (MF_D)
  ) u_exec (
      .clk         (clk),
      .rst         (rst),
      .cfg_ctx_base(cfg_ctx_base),
      .hq_push     (hq_push),
      .hq_rd       (hq_rd),
      .hq_wr       (hq_wr),
      .hq_pay      (hq_pay),
      .hq_mask     (hq_mask),
      .hq_evict    (hq_evict),
      .hq_fill     (hq_fill),
      .hq_rsp      (hq_rsp),
      .hq_rsp_line (hq_rsp_line),
      .hq_free     (hq_free),
      .hq_dbg      (hq_dbg),
      .hq_set      (hq_set),
      .hq_way      (hq_way),
      .hq_qid      (hq_qid),
      .hq_vqid     (hq_vqid),
      .hq_client   (hq_client),
      .hq_tag      (hq_tag),
      .hq_idx      (hq_idx),
      .hq_info     (hq_info),
      .hq_count    (hq_count),
      .df_valid    (df_valid),
      .df_ready    (df_ready),
      .df_idx      (df_idx),
      .df_client   (df_client),
      .df_tag      (df_tag),
      .df_write    (df_write),
      .drn_load    (drn_load),
      .asm_line    (asm_line),
      .drn_err     (drn_err),
      .fin_req     (fin_req),
      .fin_set     (fin_set),
      .fin_way     (fin_way),
      .fin_done    (fin_done),
      .drn_dirty   (drn_dirty),
      .rob_rd_en   (rob_rd_en),
      .rob_rd_idx  (rob_rd_idx),
      .rob_wdata   (rob_wdata),
      .rob_wmask   (rob_wmask),
      .rob_free_en (rob_free_en),
      .rob_free_idx(rob_free_idx),
      .wbq_push    (wbq_push),
      .wbq_addr    (wbq_addr),
      .wbq_line    (wbq_line),
      .wbq_count   (wbq_count),
      .mf_push     (mf_push),
      .mf_addr     (mf_addr),
      .mf_qid      (mf_qid),
      .mf_way      (mf_way),
      .mf_count    (mf_count),
      .rsp_valid   (rsp_valid),
      .rsp_client  (rsp_client),
      .rsp_tag     (rsp_tag),
      .rsp_data    (rsp_data),
      .rsp_err     (rsp_err),
      .rsp_info    (rsp_info),
      .ev_dbg      (ev_dbg)
  );

  omr_ctx_fill #(
      .QID_W (QID_W),
      .SET_W (SET_W),
      .WAY_W (WAY_W),
      .ROB_W (ROB_W),
      .DATA_W(DATA_W),
      .MF_D  (MF_D),
      .DF_D  (DF_D)
  ) u_fill (
      .clk           (clk),
      .rst           (rst),
      .mf_push       (mf_push),
      .mf_addr       (mf_addr),
      .mf_qid        (mf_qid),
      .mf_way        (mf_way),
      .mf_count      (mf_count),
      .m_dma_rd_valid(m_dma_rd_valid),
      .m_dma_rd_ready(m_dma_rd_ready),
      .m_dma_rd_addr (m_dma_rd_addr),
      .m_dma_rd_len  (m_dma_rd_len),
      .m_dma_rd_tag  (m_dma_rd_tag),
      .s_dma_rd_valid(s_dma_rd_valid),
      .s_dma_rd_ready(s_dma_rd_ready),
      .s_dma_rd_data (s_dma_rd_data),
      .s_dma_rd_tag  (s_dma_rd_tag),
      .s_dma_rd_last (s_dma_rd_last),
      .s_dma_rd_err  (s_dma_rd_err),
      .deq_valid     (deq_valid),
      .deq_ready     (deq_ready),
      .deq_line      (deq_line),
      .m_deq_valid   (m_deq_valid),
      .m_deq_data    (m_deq_data),
      .m_deq_empty   (m_deq_empty),
      .enq_valid     (enq_valid),
      .enq_line      (enq_line),
      .u_enq_now     (u_enq_now),
      .u_enq_line    (u_enq_line),
      .df_valid      (df_valid),
      .df_ready      (df_ready),
      .df_idx        (df_idx),
      .df_client     (df_client),
      .df_tag        (df_tag),
      .df_write      (df_write),
      .drn_load      (drn_load),
      .asm_line      (asm_line),
      .drn_err       (drn_err),
      .fin_req       (fin_req),
      .fin_set       (fin_set),
      .fin_way       (fin_way),
      .fin_done      (fin_done),
      .drn_dirty     (drn_dirty),
      .term_valid    (term_valid),
      .term_line     (term_line),
      .term_ok       (term_ok),
      .term_dirty    (term_dirty),
      .brk_qid       (brk_qid),
      .brk_hit       (brk_hit),
      .brk_fill      (brk_fill),
      .ferr_block    (werr_valid),
      .ferr_valid    (ferr_valid),
      .ferr_qid      (ferr_qid)
  );

  // Broken-queue set: a queue whose write-back failed answers fill errors until its INVAL.
  // BRK_N = 0 builds no set (a later fill reads DRAM's older context).
  generate
    if (BRK_N > 0) begin : g_brk
      omr_ctx_brk #(
          .QID_W(QID_W),
          .BRK_N(BRK_N)
      ) u_brk (
          .clk      (clk),
          .rst      (rst),
          .ins_valid(werr_valid),
          .ins_qid  (werr_qid),
          .rm_valid (inv_done),
          .rm_qid   (u_qid),
          .q_qid    (brk_qid),
          .q_hit    (brk_hit),
          .count    (brk_count),
          .ovf      (brk_ovf)
      );
    end else begin : g_no_brk
      assign brk_hit   = 1'b0;
      assign brk_count = {BRK_CNT_W{1'b0}};
      assign brk_ovf   = 1'b0;
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_brk = ^{inv_done, brk_qid};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  omr_ctx_wb #(
      .QID_W (QID_W),
      .LINE_W(LINE_IDX_W),
      .WB_W  (WB_W),
      .DATA_W(DATA_W),
      .WBQ_D (WBQ_D)
  ) u_wb (
      .clk            (clk),
      .rst            (rst),
      .u_qid          (u_qid),
      .match          (wb_match),
      .match_idx      (wb_match_idx),
      .alloc          (wb_alloc),
      .alloc_qid      (wb_alloc_qid),
      .waiter         (wb_waiter),
      .waiter_idx     (wb_waiter_idx),
      .waiter_line    (wb_waiter_line),
      .free_cnt       (wb_free),
      .q_push         (wbq_push),
      .q_addr         (wbq_addr),
      .q_line         (wbq_line),
      .q_count        (wbq_count),
      .m_dma_wr_valid (m_dma_wr_valid),
      .m_dma_wr_ready (m_dma_wr_ready),
      .m_dma_wr_addr  (m_dma_wr_addr),
      .m_dma_wr_len   (m_dma_wr_len),
      .m_dma_wr_tag   (m_dma_wr_tag),
      .m_dma_wrd_valid(m_dma_wrd_valid),
      .m_dma_wrd_ready(m_dma_wrd_ready),
      .m_dma_wrd_data (m_dma_wrd_data),
      .m_dma_wrd_last (m_dma_wrd_last),
      .s_dma_wrc_valid(s_dma_wrc_valid),
      .s_dma_wrc_tag  (s_dma_wrc_tag),
      .s_dma_wrc_err  (s_dma_wrc_err),
      .wbc_clr_valid  (wbc_clr_valid),
      .wbc_clr_line   (wbc_clr_line),
      .werr_valid     (werr_valid),
      .werr_qid       (werr_qid),
      .ev_wb          (ev_wb),
      .ev_wb_err      (ev_wb_err)
  );

  // Per-line logical queues of waiting requests (the reference design's dynamic multi-queue).
  // Peek is not used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                  enq_ready;
  wire                  m_peek_valid;
  wire [     ENQ_W-1:0] m_peek_data;
  wire [LINE_IDX_W-1:0] m_peek_qid;
  wire                  m_peek_empty;
  wire                  s_peek_ready;
  wire [LINE_IDX_W-1:0] m_deq_line;
  /* verilator lint_on UNUSEDSIGNAL */

  omr_dmq #(
      .NUM_Q(CTX_ENTRIES),
      .DEPTH(CTX_ROB),
      .WIDTH(ENQ_W)
  ) u_dmq (
      .clk         (clk),
      .rst         (rst),
      .s_enq_valid (enq_valid),
      .s_enq_ready (enq_ready),
      .s_enq_qid   (enq_line),
      .s_enq_data  (enq_data),
      .s_deq_valid (deq_valid),
      .s_deq_ready (deq_ready),
      .s_deq_qid   (deq_line),
      .m_deq_valid (m_deq_valid),
      .m_deq_data  (m_deq_data),
      .m_deq_qid   (m_deq_line),
      .m_deq_empty (m_deq_empty),
      .s_peek_valid(1'b0),
      .s_peek_ready(s_peek_ready),
      .s_peek_qid  ({LINE_IDX_W{1'b0}}),
      .m_peek_valid(m_peek_valid),
      .m_peek_data (m_peek_data),
      .m_peek_qid  (m_peek_qid),
      .m_peek_empty(m_peek_empty),
      .free_count  (dmq_free),
      .init_done   (dmq_init_done)
  );

  // ------------------------------------------------------------------------------------------
  // Error report and events
  // ------------------------------------------------------------------------------------------
  // A write-back error and a fill error never meet: the drain of a failed fill does not start
  // in a cycle that reports a write-back error (ferr_block).
  reg             err_valid_reg;
  reg [QID_W-1:0] err_qid_reg;
  reg [      3:0] err_code_reg;
  reg [ EV_W-1:0] ev_reg;
  reg [ EV_W-1:0] ev_next;

  always @(posedge clk) begin
    if (rst) begin
      err_valid_reg <= 1'b0;
    end else begin
      err_valid_reg <= werr_valid || ferr_valid;
    end
  end

  always @(posedge clk) begin
    if (werr_valid || ferr_valid) begin
      err_qid_reg  <= werr_valid ? werr_qid : ferr_qid;
      err_code_reg <= werr_valid ? ERR_WB[3:0] : ERR_FILL[3:0];
    end
  end

  always @* begin
    ev_next              = {EV_W{1'b0}};
    ev_next[EV_HIT]      = ev_hit;
    ev_next[EV_MISS]     = ev_miss;
    ev_next[EV_MERGE]    = ev_merge;
    ev_next[EV_EVICT]    = ev_evict;
    ev_next[EV_WB]       = ev_wb;
    ev_next[EV_SETWAIT]  = ev_setwait;
    ev_next[EV_FILL_ERR] = ferr_valid;
    ev_next[EV_WB_ERR]   = ev_wb_err;
    ev_next[EV_DBG]      = ev_dbg;
    ev_next[EV_PARK]     = ev_park;
    ev_next[EV_WBWAIT]   = ev_wbwait;
    ev_next[EV_BRK_FILL] = brk_fill;
  end

  always @(posedge clk) begin
    if (rst) begin
      ev_reg <= {EV_W{1'b0}};
    end else begin
      ev_reg <= ev_next;
    end
  end

  assign m_err_valid = err_valid_reg;
  assign m_err_qid   = err_qid_reg;
  assign m_err_code  = err_code_reg;
  assign ev_pulse    = ev_reg;
  assign brk_cnt     = {{(6 - BRK_CNT_W) {1'b0}}, brk_count};

endmodule
