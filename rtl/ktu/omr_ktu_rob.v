// omr_ktu_rob: result reorder buffer and release of one key unit client.
// Function: one result per request entry, written by the lookup pipeline's commit in any order;
//   released one piece per cycle into a two-entry output queue, the second piece of a request
//   that crosses 4 KB in the cycle after the first. QP_ORDER = 0: from the head entry, in
//   request order. QP_ORDER = 1: a round-robin pick among the request queue's candidates (first
//   entries of whole committed packets whose queue predecessor is released) is registered as
//   the current entry; the packet's further entries (linked by the request queue) are released
//   next, so a packet's pieces stay consecutive. A released request frees its entry (pop to
//   the request queue). With REPORT set, a failed request is released only together with a
//   grant of the unit's error queue.
// Latency: a result committed in cycle t to the head entry is released in cycle t+1 and is on
//   m_ in cycle t+2 (output queue registered); QP_ORDER = 1 releases a pick made while no
//   release is in progress in the pick's cycle (t+1 after the commit that made the candidate),
//   and registers the pick after a packet's end (one cycle between packets).
// Handshakes: s_cm is a push without ready (the entry is reserved); m_ valid/ready (tie m_ready
//   high for a client without ready); m_rep_req/s_rep_gnt in one cycle (gnt only with req).
`include "omr_defs.vh"

module omr_ktu_rob #(
    parameter integer DEPTH    = 8,
    parameter integer REPORT   = 1,
    parameter integer QP_ORDER = 0,
    parameter integer TAG_W    = `OMR_TAG_W  // request tag bits
) (
    input  wire                     clk,           // clock
    input  wire                     rst,           // synchronous reset, active high
    // commit from the lookup pipeline
    input  wire                     s_cm_valid,    // result for this client
    input  wire [$clog2(DEPTH)-1:0] s_cm_slot,     // its entry
    input  wire                     s_cm_err,      // violation or walk error
    input  wire [   `OMR_ERR_W-1:0] s_cm_syn,      // its syndrome
    input  wire                     s_cm_split,    // two pieces
    input  wire [  `OMR_ADDR_W-1:0] s_cm_addr_a,   // first piece address
    input  wire [  `OMR_FLEN_W-1:0] s_cm_len_a,    // first piece length
    input  wire [             35:0] s_cm_ppn_b,    // second piece page number
    input  wire [  `OMR_FLEN_W-1:0] s_cm_len_b,    // second piece length
    // request queue: head entry, candidates, fields of the entry being released
    input  wire [$clog2(DEPTH)-1:0] s_head_slot,   // head entry
    input  wire [        DEPTH-1:0] s_cand,        // entries a release may start (QP_ORDER = 1)
    output wire [$clog2(DEPTH)-1:0] m_rel_slot,    // entry being released
    input  wire                     s_head_first,  // its first flag
    input  wire                     s_head_last,   // its last flag
    input  wire [        TAG_W-1:0] s_head_tag,    // its tag
    input  wire [$clog2(DEPTH)-1:0] s_head_next,   // next entry of its packet (QP_ORDER = 1)
    output wire                     m_pop,         // entry m_rel_slot released
    // error report request (failed request at the head)
    output wire                     m_rep_req,     // wants the error queue
    input  wire                     s_rep_gnt,     // error queue granted
    output wire [   `OMR_ERR_W-1:0] m_rep_code,    // syndrome to report
    // result pieces
    output wire                     m_valid,       // piece
    input  wire                     m_ready,       // taken
    output wire [  `OMR_ADDR_W-1:0] m_addr,        // physical address (0 on error)
    output wire [  `OMR_FLEN_W-1:0] m_len,         // bytes
    output wire                     m_first,       // first piece of the packet
    output wire                     m_last,        // last piece of the request or packet
    output wire                     m_err,         // refused
    output wire [   `OMR_ERR_W-1:0] m_syn,         // its syndrome
    output wire [        TAG_W-1:0] m_tag          // request tag
);

  localparam integer SLOT_W = $clog2(DEPTH);
  // Piece layout: {tag, syn, err, last, first, len, addr}
  localparam integer O_ADDR = 0;
  localparam integer O_LEN = O_ADDR + `OMR_ADDR_W;
  localparam integer O_FIRST = O_LEN + `OMR_FLEN_W;
  localparam integer O_LAST = O_FIRST + 1;
  localparam integer O_ERR = O_LAST + 1;
  localparam integer O_SYN = O_ERR + 1;
  localparam integer O_TAG = O_SYN + `OMR_ERR_W;
  localparam integer OUT_W = O_TAG + TAG_W;
  localparam integer OUT_DEPTH = 2;

  generate
    if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_bad_depth
      $error("omr_ktu_rob: DEPTH must be a power of two of at least 2");
    end
  endgenerate

  // Result fields (datapath) and done flags (control)
  reg                   err_mem    [0:DEPTH-1];
  reg [ `OMR_ERR_W-1:0] syn_mem    [0:DEPTH-1];
  reg                   split_mem  [0:DEPTH-1];
  reg [`OMR_ADDR_W-1:0] addr_a_mem [0:DEPTH-1];
  reg [`OMR_FLEN_W-1:0] len_a_mem  [0:DEPTH-1];
  reg [           35:0] ppn_b_mem  [0:DEPTH-1];
  reg [`OMR_FLEN_W-1:0] len_b_mem  [0:DEPTH-1];
  reg [      DEPTH-1:0] done_reg;
  reg                   second_reg;

  always @(posedge clk) begin
    if (s_cm_valid) begin
      err_mem[s_cm_slot]    <= s_cm_err;
      syn_mem[s_cm_slot]    <= s_cm_syn;
      split_mem[s_cm_slot]  <= s_cm_split;
      addr_a_mem[s_cm_slot] <= s_cm_addr_a;
      len_a_mem[s_cm_slot]  <= s_cm_len_a;
      ppn_b_mem[s_cm_slot]  <= s_cm_ppn_b;
      len_b_mem[s_cm_slot]  <= s_cm_len_b;
    end
  end

  // Entry being released: the head (QP_ORDER = 0) or the current pick (QP_ORDER = 1).
  wire [SLOT_W-1:0] rel_slot;
  wire              rel_on;
  wire              out_ready;
  wire              head_done = done_reg[rel_slot];
  wire              head_err = err_mem[rel_slot];
  wire              head_split = split_mem[rel_slot];
  // A failed request is one piece, so it is reported at its only release.
  wire              need_rep = (REPORT != 0) && head_err;
  wire              can_rel = rel_on && head_done && out_ready;
  wire              rel = can_rel && (!need_rep || s_rep_gnt);
  wire              rel_last = second_reg || !head_split;

  assign m_rep_req  = can_rel && need_rep;
  assign m_rep_code = syn_mem[rel_slot];
  assign m_pop      = rel && rel_last;
  assign m_rel_slot = rel_slot;

  generate
    if (QP_ORDER == 0) begin : g_in_order
      assign rel_slot = s_head_slot;
      assign rel_on   = 1'b1;
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_in_order = ^{s_cand, s_head_next};
      /* verilator lint_on UNUSEDSIGNAL */
    end else begin : g_qp_order
      reg               cur_valid_reg;
      reg  [SLOT_W-1:0] cur_slot_reg;
      wire [ DEPTH-1:0] pick_req;
      wire [ DEPTH-1:0] pick_gnt;
      wire [SLOT_W-1:0] pick_idx;
      wire              pkt_end = m_pop && s_head_last;
      wire              pick_go = (!cur_valid_reg || pkt_end) && (pick_req != {DEPTH{1'b0}});
      // With no release in progress the pick is released in its own cycle (no cycle for the
      // pick on an idle client); after a packet's end the next pick is registered first.
      wire              pick_now = !cur_valid_reg && (pick_req != {DEPTH{1'b0}});
      // The current entry is still a candidate until it is released: leave it out.
      wire [ DEPTH-1:0] cur_mask = {{(DEPTH - 1) {1'b0}}, cur_valid_reg} << cur_slot_reg;

      assign pick_req = s_cand & ~cur_mask;
      assign rel_slot = cur_valid_reg ? cur_slot_reg : pick_idx;
      assign rel_on   = cur_valid_reg || pick_now;

      omr_rr_arb #(
          .N(DEPTH)
      ) u_pick (
          .clk      (clk),
          .rst      (rst),
          .req      (pick_req),
          .grant    (pick_gnt),
          .grant_idx(pick_idx),
          .accept   (pick_go)
      );

      // After an entry that is not its packet's last, the packet's next entry is released
      // (its result is committed: the packet was whole when picked).
      always @(posedge clk) begin
        if (rst) begin
          cur_valid_reg <= 1'b0;
          cur_slot_reg  <= {SLOT_W{1'b0}};
        end else if (!cur_valid_reg) begin
          // A pick released whole in its cycle leaves nothing current; one released in part
          // goes on at its packet's next entry, or at its second piece.
          cur_valid_reg <= pick_now && !pkt_end;
          cur_slot_reg  <= m_pop ? s_head_next : pick_idx;
        end else if (pkt_end) begin
          cur_valid_reg <= pick_go;
          cur_slot_reg  <= pick_idx;
        end else if (m_pop) begin
          cur_slot_reg <= s_head_next;
        end
      end

      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_qp_order = ^{s_head_slot, pick_gnt};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      second_reg <= 1'b0;
    end else if (rel) begin
      second_reg <= !rel_last;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      done_reg <= {DEPTH{1'b0}};
    end else begin
      if (s_cm_valid) done_reg[s_cm_slot] <= 1'b1;
      if (m_pop) done_reg[rel_slot] <= 1'b0;
    end
  end

  // Piece of the head entry: the first piece, or the second after the first left.
  wire [OUT_W-1:0] piece;
  wire [`OMR_ADDR_W-1:0] piece_addr = second_reg ? {ppn_b_mem[rel_slot], 12'd0} :
      addr_a_mem[rel_slot];
  wire [`OMR_FLEN_W-1:0] piece_len = second_reg ? len_b_mem[rel_slot] : len_a_mem[rel_slot];
  wire piece_first = s_head_first && !second_reg;
  wire piece_last = s_head_last && rel_last;
  assign piece = {
    s_head_tag, syn_mem[rel_slot], head_err, piece_last, piece_first, piece_len, piece_addr
  };

  wire [              OUT_W-1:0] out_q;
  wire [$clog2(OUT_DEPTH+1)-1:0] out_count;
  omr_sync_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk    (clk),
      .rst    (rst),
      .s_valid(rel),
      .s_ready(out_ready),
      .s_data (piece),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (out_q),
      .count  (out_count)
  );

  assign m_addr  = out_q[O_ADDR+:`OMR_ADDR_W];
  assign m_len   = out_q[O_LEN+:`OMR_FLEN_W];
  assign m_first = out_q[O_FIRST];
  assign m_last  = out_q[O_LAST];
  assign m_err   = out_q[O_ERR];
  assign m_syn   = out_q[O_SYN+:`OMR_ERR_W];
  assign m_tag   = out_q[O_TAG+:TAG_W];

  /* verilator lint_off UNUSEDSIGNAL */
  // The output queue's count is not needed: its registered s_ready gates the release.
  wire unused_rob = ^{out_count, SLOT_W[0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
