// omr_ctx_arb: arbitration stage (A) of the context cache.
// Function: grants one lookup per cycle to a parked head re-tried by omr_ctx_park, to a restart
//   of a waiting set, or, round-robin (omr_rr_arb), to one of the six client ports. A client is
//   eligible only while every resource its request may need in the lookup stage is free: a hit
//   FIFO entry for every operation, and for all but DBG_WAY also a ROB entry in each bank, a
//   write-back table entry, dmq slots and parking (ready after its reset sweep). An internal
//   request takes a slot no client is eligible for, or one slot after INT_AGE cycles refused
//   while clients were eligible: it delays a new client request at most once per INT_AGE + 1
//   cycles. The granted request's fields are muxed to the lookup stage; a client's payload is
//   written into its ROB entry in this cycle.
// Latency: combinational: ready and the A-stage outputs depend on valid in the same cycle (the
//   channel rules allow ready to depend on valid); every other input is registered.
// Handshakes: s_*_req valid/ready per client (cl_valid/cl_ready here).
`include "omr_defs.vh"

module omr_ctx_arb #(
    parameter QID_W = 15,
    parameter ROB_W = 8
) (
    input  wire                         clk,          // clock
    input  wire                         rst,          // synchronous reset, active high
    // client requests, client c at bits [c*W +: W]
    input  wire [                  5:0] cl_valid,     // request valid
    output wire [                  5:0] cl_ready,     // request accepted
    input  wire [          6*QID_W-1:0] cl_qid,       // qid
    input  wire [  6*`OMR_CTX_OP_W-1:0] cl_op,        // operation
    input  wire [     6*`OMR_TAG_W-1:0] cl_tag,       // tag
    input  wire [6*`OMR_CTX_LINE_W-1:0] cl_wdata,     // write data
    input  wire [6*`OMR_CTX_MASK_W-1:0] cl_wmask,     // byte mask
    // internal requesters
    input  wire                         rty_req,      // parked head re-tried
    input  wire [            QID_W-1:0] rty_qid,      // its fields
    input  wire [    `OMR_CTX_OP_W-1:0] rty_op,       // operation
    input  wire [                  2:0] rty_client,   // client
    input  wire [       `OMR_TAG_W-1:0] rty_tag,      // tag
    input  wire [            ROB_W-1:0] rty_idx,      // ROB entry
    output wire                         rty_grant,    // parked head granted
    input  wire                         rs_req,       // restart of a waiting set
    input  wire [            QID_W-1:0] rs_qid,       // the set, in the low bits
    output wire                         rs_grant,     // restart granted
    // resources
    input  wire                         hq_ok,        // the hit FIFO can take an entry
    input  wire                         wb_ok,        // write-back table and dmq space
    input  wire                         rty_ok,       // parking ready
    input  wire                         rob_ok,       // a ROB entry in each bank
    input  wire [            ROB_W-1:0] rob_idx,      // the ROB entry offered
    // A-stage request to the lookup stage and the ROB
    output wire                         a_valid,      // a request is granted
    output wire [                  1:0] a_kind,       // client, parked head or restart
    output wire [    `OMR_CTX_OP_W-1:0] a_op,         // operation
    output wire [            QID_W-1:0] a_qid,        // qid
    output wire [                  2:0] a_client,     // client port
    output wire [       `OMR_TAG_W-1:0] a_tag,        // tag
    output wire [            ROB_W-1:0] a_idx,        // ROB entry
    output wire                         a_rob_alloc,  // allocate a ROB entry
    output wire                         a_rob_wr,     // and write the payload
    output wire [  `OMR_CTX_LINE_W-1:0] a_wdata,      // payload data
    output wire [  `OMR_CTX_MASK_W-1:0] a_wmask       // payload mask
);

  localparam NCL = 6;
  localparam OP_W = `OMR_CTX_OP_W;
  localparam TAG8_W = `OMR_TAG_W;
  localparam LINE_W = `OMR_CTX_LINE_W;
  localparam MASK_W = `OMR_CTX_MASK_W;
  localparam [1:0] KIND_CLIENT = 2'd0;
  localparam [1:0] KIND_RETRY = 2'd1;
  localparam [1:0] KIND_RESTART = 2'd2;
  localparam [OP_W-1:0] OP_WRITE = `OMR_CTX_OP_WRITE;
  localparam [OP_W-1:0] OP_INSTALL = `OMR_CTX_OP_INSTALL;
  localparam [OP_W-1:0] OP_DBG = `OMR_CTX_OP_DBG_WAY;
  // Cycles an internal request waits behind eligible clients before it takes a slot. Re-tries
  // and restarts then cost new client requests at most one slot in INT_AGE + 1 while clients
  // are eligible; against a fill's memory latency the wait is short.
  localparam INT_AGE = 15;
  localparam AGE_W = 4;
  localparam [AGE_W-1:0] AGE_MAX = INT_AGE;

  generate
    if (INT_AGE < 1 || INT_AGE >= (1 << AGE_W)) begin : g_bad_age
      $error("omr_ctx_arb: INT_AGE must be 1 .. 2**AGE_W - 1");
    end
  endgenerate

  reg     [  NCL-1:0] elig;
  wire    [  NCL-1:0] grant;
  wire    [      2:0] grant_idx;
  wire                int_allowed;
  wire                g_rty;
  wire                g_rs;
  wire                g_cl;
  wire                int_pend;
  reg     [AGE_W-1:0] int_age_reg;
  reg     [AGE_W-1:0] int_age_next;

  integer             c1;
  always @* begin
    for (c1 = 0; c1 < NCL; c1 = c1 + 1) begin
      elig[c1] = cl_valid[c1] && hq_ok &&
          ((cl_op[c1*OP_W+:OP_W] == OP_DBG) || (wb_ok && rty_ok && rob_ok));
    end
  end

  // A re-tried head never takes a second park slot (it stays at the head of its set), so it
  // needs no parking check; a restart only pushes a fill into the hit FIFO.
  assign int_pend    = (rty_req && hq_ok && wb_ok) || (rs_req && hq_ok);
  assign int_allowed = (elig == {NCL{1'b0}}) || (int_age_reg == AGE_MAX);
  assign g_rty       = rty_req && hq_ok && wb_ok && int_allowed;
  assign g_rs        = rs_req && hq_ok && int_allowed && !g_rty;

  omr_rr_arb #(
      .N(NCL)
  ) u_rr (
      .clk      (clk),
      .rst      (rst),
      .req      (elig & {NCL{!(g_rty || g_rs)}}),
      .grant    (grant),
      .grant_idx(grant_idx),
      .accept   (g_cl)
  );

  assign g_cl = |grant;

  // Age of the waiting internal request: counts the cycles it was refused for an eligible
  // client, saturates at AGE_MAX and clears when an internal request is granted or none waits.
  always @* begin
    int_age_next = int_age_reg;
    if (g_rty || g_rs || !int_pend) begin
      int_age_next = {AGE_W{1'b0}};
    end else if (int_age_reg != AGE_MAX) begin
      int_age_next = int_age_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      int_age_reg <= {AGE_W{1'b0}};
    end else begin
      int_age_reg <= int_age_next;
    end
  end

  // One-hot AND-OR mux of the granted client's fields.
  reg     [ QID_W-1:0] m_qid;
  reg     [  OP_W-1:0] m_op;
  reg     [TAG8_W-1:0] m_tag;
  reg     [LINE_W-1:0] m_wdata;
  reg     [MASK_W-1:0] m_wmask;
  integer              c2;
  always @* begin
    m_qid   = {QID_W{1'b0}};
    m_op    = {OP_W{1'b0}};
    m_tag   = {TAG8_W{1'b0}};
    m_wdata = {LINE_W{1'b0}};
    m_wmask = {MASK_W{1'b0}};
    for (c2 = 0; c2 < NCL; c2 = c2 + 1) begin
      m_qid   = m_qid | (cl_qid[c2*QID_W+:QID_W] & {QID_W{grant[c2]}});
      m_op    = m_op | (cl_op[c2*OP_W+:OP_W] & {OP_W{grant[c2]}});
      m_tag   = m_tag | (cl_tag[c2*TAG8_W+:TAG8_W] & {TAG8_W{grant[c2]}});
      m_wdata = m_wdata | (cl_wdata[c2*LINE_W+:LINE_W] & {LINE_W{grant[c2]}});
      m_wmask = m_wmask | (cl_wmask[c2*MASK_W+:MASK_W] & {MASK_W{grant[c2]}});
    end
  end

  assign cl_ready    = grant;
  assign rty_grant   = g_rty;
  assign rs_grant    = g_rs;
  assign a_valid     = g_rty || g_rs || g_cl;
  assign a_kind      = g_rty ? KIND_RETRY : (g_rs ? KIND_RESTART : KIND_CLIENT);
  assign a_op        = g_rty ? rty_op : m_op;
  assign a_qid       = g_rty ? rty_qid : (g_rs ? rs_qid : m_qid);
  assign a_client    = g_rty ? rty_client : grant_idx;
  assign a_tag       = g_rty ? rty_tag : m_tag;
  assign a_idx       = g_rty ? rty_idx : rob_idx;
  assign a_rob_alloc = g_cl && (m_op != OP_DBG);
  assign a_rob_wr    = g_cl && ((m_op == OP_WRITE) || (m_op == OP_INSTALL));
  assign a_wdata     = m_wdata;
  assign a_wmask     = m_wmask;

endmodule
