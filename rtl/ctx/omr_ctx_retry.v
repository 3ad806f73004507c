// omr_ctx_retry: retry queue of the context cache: requests that cannot be decided yet.
// Function: a FIFO of DEPTH parked requests (qid, op, client, tag, ROB index) in flops, with a
//   qid compare over every entry. A request parks when its set has no replaceable way, when an
//   INSTALL, FLUSH or INVAL meets a line still waiting for its fill, when an INSTALL or FLUSH
//   meets a write-back in flight for its qid, after a dirty FLUSH (until the write response),
//   and whenever an older request of its qid is parked (match), which keeps per-qid order.
//   The head is offered to the arbiter again after a wake event: a drain ended, a write-back
//   completed, or the previous head left. One re-try is in flight at a time. While the head
//   waits for a way of its set (head_noway), new misses of that set park behind it, so the
//   way freed by the next drain goes to the head.
// Latency: the head is offered in the cycle after a wake; its lookup decides pop or re-park
//   one cycle after it is granted.
// Handshakes: push, pop and re-park come from the lookup stage; the arbiter reserves an entry
//   before a request that may park is accepted, so a push always finds space.
// Ordering: a wake that arrives while the head is in flight is kept and causes one more try,
//   so no wake is lost between the lookup decision and the state change that caused it.
`include "omr_defs.vh"

module omr_ctx_retry #(
    parameter QID_W = 15,
    parameter ROB_W = 8,
    parameter DEPTH = 8
) (
    input  wire                       clk,          // clock
    input  wire                       rst,          // synchronous reset, active high
    // lookup stage
    input  wire                       push,         // park the request in the lookup stage
    input  wire                       pop,          // the head was decided
    input  wire                       repark,       // the head stays parked
    input  wire [          QID_W-1:0] in_qid,       // qid of the request in the lookup stage
    input  wire [  `OMR_CTX_OP_W-1:0] in_op,        // its operation
    input  wire [                2:0] in_client,    // its client
    input  wire [     `OMR_TAG_W-1:0] in_tag,       // its tag
    input  wire [          ROB_W-1:0] in_idx,       // its ROB entry
    input  wire                       in_is_head,   // it is the head being re-tried
    input  wire                       in_noway,     // it parks because its set is full
    output wire                       match,        // an older parked request has in_qid
    // re-try to the arbiter
    output wire                       head_req,     // the head asks for a lookup slot
    output wire [          QID_W-1:0] head_qid,     // head fields
    output wire [  `OMR_CTX_OP_W-1:0] head_op,      // operation
    output wire [                2:0] head_client,  // client
    output wire [     `OMR_TAG_W-1:0] head_tag,     // tag
    output wire [          ROB_W-1:0] head_idx,     // ROB entry
    output wire                       head_noway,   // the head waits for a way of its set
    input  wire                       head_grant,   // the head was granted
    // wake and space
    input  wire                       wake,         // a line or write-back state changed
    output wire [$clog2(DEPTH+1)-1:0] free_cnt      // free entries
);

  localparam PTR_W = $clog2(DEPTH);
  localparam CNT_W = $clog2(DEPTH + 1);
  localparam OP_W = `OMR_CTX_OP_W;
  localparam TAG8_W = `OMR_TAG_W;

  generate
    if (DEPTH < 2 || (1 << PTR_W) != DEPTH) begin : g_bad_depth
      $error("omr_ctx_retry: DEPTH must be a power of two, at least 2");
    end
  endgenerate

  reg     [ DEPTH-1:0] v_reg;
  reg     [ DEPTH-1:0] v_next;
  reg     [ QID_W-1:0] qid_reg       [0:DEPTH-1];
  reg     [  OP_W-1:0] op_reg        [0:DEPTH-1];
  reg     [       2:0] client_reg    [0:DEPTH-1];
  reg     [TAG8_W-1:0] tag_reg       [0:DEPTH-1];
  reg     [ ROB_W-1:0] idx_reg       [0:DEPTH-1];
  reg     [ DEPTH-1:0] noway_reg;
  reg     [ PTR_W-1:0] head_reg;
  reg     [ PTR_W-1:0] tail_reg;
  reg     [ CNT_W-1:0] cnt_reg;
  reg     [ CNT_W-1:0] cnt_next;
  reg                  wake_reg;
  reg                  wake_next;
  reg                  inflight_reg;
  reg                  inflight_next;
  reg     [ DEPTH-1:0] hit_vec;

  // Compare with every parked entry. The head is the oldest parked request, so when it is the
  // request being re-tried no parked request is older and the match is ignored.
  integer              i;
  always @* begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      hit_vec[i] = v_reg[i] && (qid_reg[i] == in_qid);
    end
  end

  assign match = |hit_vec && !in_is_head;

  always @* begin
    v_next = v_reg;
    if (pop) begin
      v_next[head_reg] = 1'b0;
    end
    if (push) begin
      v_next[tail_reg] = 1'b1;
    end
  end

  always @* begin
    cnt_next = cnt_reg;
    if (push && !pop) begin
      cnt_next = cnt_reg + 1'b1;
    end else if (pop && !push) begin
      cnt_next = cnt_reg - 1'b1;
    end
  end

  // A wake is kept until the head is granted; a pop wakes the next head.
  always @* begin
    wake_next = wake_reg;
    if (head_grant) begin
      wake_next = 1'b0;
    end
    if (wake || pop) begin
      wake_next = 1'b1;
    end
  end

  always @* begin
    inflight_next = inflight_reg;
    if (head_grant) begin
      inflight_next = 1'b1;
    end else if (pop || repark) begin
      inflight_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      v_reg        <= {DEPTH{1'b0}};
      head_reg     <= {PTR_W{1'b0}};
      tail_reg     <= {PTR_W{1'b0}};
      cnt_reg      <= {CNT_W{1'b0}};
      wake_reg     <= 1'b0;
      inflight_reg <= 1'b0;
    end else begin
      v_reg        <= v_next;
      head_reg     <= pop ? head_reg + 1'b1 : head_reg;
      tail_reg     <= push ? tail_reg + 1'b1 : tail_reg;
      cnt_reg      <= cnt_next;
      wake_reg     <= wake_next;
      inflight_reg <= inflight_next;
    end
  end

  always @(posedge clk) begin
    if (push) begin
      qid_reg[tail_reg]    <= in_qid;
      op_reg[tail_reg]     <= in_op;
      client_reg[tail_reg] <= in_client;
      tag_reg[tail_reg]    <= in_tag;
      idx_reg[tail_reg]    <= in_idx;
    end
  end

  // The park reason of an entry is refreshed each time the head is re-parked.
  always @(posedge clk) begin
    if (push) begin
      noway_reg[tail_reg] <= in_noway;
    end
    if (repark) begin
      noway_reg[head_reg] <= in_noway;
    end
  end

  assign head_req    = (cnt_reg != {CNT_W{1'b0}}) && wake_reg && !inflight_reg;
  assign head_qid    = qid_reg[head_reg];
  assign head_op     = op_reg[head_reg];
  assign head_client = client_reg[head_reg];
  assign head_tag    = tag_reg[head_reg];
  assign head_idx    = idx_reg[head_reg];
  assign head_noway  = (cnt_reg != {CNT_W{1'b0}}) && noway_reg[head_reg];
  assign free_cnt    = DEPTH[CNT_W-1:0] - cnt_reg;

endmodule
