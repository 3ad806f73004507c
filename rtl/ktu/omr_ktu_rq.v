// omr_ktu_rq: request queue of one key unit client.
// Function: DEPTH entries holding the request fields from acceptance until the request's last
//   piece is released; the pipeline reads an entry at rd_slot, the reorder buffer at rel_slot.
//   Requests are issued to the pipeline in acceptance order.
//   QP_ORDER = 0: a ring with tail, issue and head pointers, released at the head in order.
//   QP_ORDER = 1 (gather clients): entries come from a free list and return to it when
//   released, so a request waiting for a walk holds only its own entry. Entries are released
//   per queue in request order and across queues in any order: each entry records its
//   predecessor, the youngest live entry of its queue at acceptance (one compare per entry,
//   no search of a RAM), and each packet's first entry counts the packet's entries not yet
//   committed and links them. m_cand marks the first entries of packets whose entries are all
//   committed and whose predecessor is released. An entry whose walk was queued waits until
//   its commit; m_wq_walk says whether the queue on s_wq_qid has such an entry.
// Latency: a request accepted in cycle t is offered for issue in cycle t+1. An entry freed in
//   cycle t accepts a new request in cycle t+1 (QP_ORDER = 1: t+2, the free list's latency).
//   s_wq_qid in cycle t is answered on m_wq_walk / m_wq_qid in t+2 (walk state of t+1).
// Handshakes: s_ valid/ready (ready depends on registered state only; at most ISS_MAX
//   requests accepted and not yet issued); m_iss_valid with s_iss_take (take only while
//   valid); s_pop only for a live entry (the head with QP_ORDER = 0).
`include "omr_defs.vh"

module omr_ktu_rq #(
    parameter integer QID_W    = 15,
    parameter integer DEPTH    = 8,
    parameter integer QP_ORDER = 0,
    parameter integer ISS_MAX  = 8,  // most requests accepted and not yet issued
    parameter integer TAG_W    = `OMR_TAG_W  // client tag bits kept per entry
) (
    input  wire                     clk,          // clock
    input  wire                     rst,          // synchronous reset, active high
    // request in
    input  wire                     s_valid,      // request offered
    output wire                     s_ready,      // a free entry
    input  wire [        QID_W-1:0] s_qid,        // queue
    input  wire [    `OMR_PD_W-1:0] s_pd,         // protection domain
    input  wire [   `OMR_KEY_W-1:0] s_key,        // key {index, tag}
    input  wire [    `OMR_VA_W-1:0] s_va,         // virtual address
    input  wire [  `OMR_FLEN_W-1:0] s_len,        // bytes, 0 to 4096
    input  wire                     s_first,      // first piece of a packet
    input  wire                     s_last,       // last piece of a packet
    input  wire [              1:0] s_acc,        // OMR_ACC_* access
    input  wire [        TAG_W-1:0] s_tag,        // client tag
    // issue to the lookup pipeline
    output wire                     m_iss_valid,  // an unissued request
    output wire [$clog2(DEPTH)-1:0] m_iss_slot,   // its entry
    input  wire                     s_iss_take,   // the pipeline took it
    // entry read port of the lookup pipeline (combinational)
    input  wire [$clog2(DEPTH)-1:0] s_rd_slot,    // entry to read
    output wire [    `OMR_PD_W-1:0] m_rd_pd,      // its protection domain
    output wire [   `OMR_KEY_W-1:0] m_rd_key,     // its key
    output wire [    `OMR_VA_W-1:0] m_rd_va,      // its virtual address
    output wire [  `OMR_FLEN_W-1:0] m_rd_len,     // its length
    output wire [              1:0] m_rd_acc,     // its access
    // commits of the lookup pipeline (packet counts, QP_ORDER = 1)
    input  wire                     s_cm_valid,   // a result for this client
    input  wire [$clog2(DEPTH)-1:0] s_cm_slot,    // its entry
    // release
    output wire [$clog2(DEPTH)-1:0] m_head_slot,  // head entry
    output wire [        DEPTH-1:0] m_cand,       // entries a release may start (QP_ORDER = 1)
    input  wire [$clog2(DEPTH)-1:0] s_rel_slot,   // entry being released
    output wire [        QID_W-1:0] m_rel_qid,    // its queue
    output wire                     m_rel_first,  // its first flag
    output wire                     m_rel_last,   // its last flag
    output wire [        TAG_W-1:0] m_rel_tag,    // its tag
    output wire [$clog2(DEPTH)-1:0] m_rel_next,   // next entry of its packet (QP_ORDER = 1)
    input  wire                     s_pop,        // an entry released (its last piece out)
    input  wire [$clog2(DEPTH)-1:0] s_pop_slot,   // that entry
    // walk state (QP_ORDER = 1)
    input  wire                     s_wk_valid,   // a walk was queued for an entry (pulse)
    input  wire [$clog2(DEPTH)-1:0] s_wk_slot,    // that entry
    input  wire [        QID_W-1:0] s_wq_qid,     // queue asked about
    output wire                     m_wq_walk,    // it has an entry waiting for a walk
    output wire [        QID_W-1:0] m_wq_qid      // the queue m_wq_walk answers for
);

  localparam integer SLOT_W = $clog2(DEPTH);
  localparam integer PTR_W = SLOT_W + 1;

  generate
    if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_bad_depth
      $error("omr_ktu_rq: DEPTH must be a power of two of at least 2");
    end
    if (ISS_MAX < 1 || ISS_MAX > DEPTH) begin : g_bad_iss
      $error("omr_ktu_rq: ISS_MAX must be 1 to DEPTH");
    end
    if (QP_ORDER != 0 && QP_ORDER != 1) begin : g_bad_order
      $error("omr_ktu_rq: QP_ORDER must be 0 or 1");
    end
    if (TAG_W < 1) begin : g_bad_tag
      $error("omr_ktu_rq: TAG_W must be at least 1");
    end
  endgenerate

  reg  [      QID_W-1:0] qid_mem   [0:DEPTH-1];
  reg  [  `OMR_PD_W-1:0] pd_mem    [0:DEPTH-1];
  reg  [ `OMR_KEY_W-1:0] key_mem   [0:DEPTH-1];
  reg  [  `OMR_VA_W-1:0] va_mem    [0:DEPTH-1];
  reg  [`OMR_FLEN_W-1:0] len_mem   [0:DEPTH-1];
  reg                    first_mem [0:DEPTH-1];
  reg                    last_mem  [0:DEPTH-1];
  reg  [            1:0] acc_mem   [0:DEPTH-1];
  reg  [      TAG_W-1:0] tag_mem   [0:DEPTH-1];

  wire                   push;
  wire [     SLOT_W-1:0] tail_slot;

  // Entry write at acceptance (datapath, no reset)
  always @(posedge clk) begin
    if (push) begin
      qid_mem[tail_slot]   <= s_qid;
      pd_mem[tail_slot]    <= s_pd;
      key_mem[tail_slot]   <= s_key;
      va_mem[tail_slot]    <= s_va;
      len_mem[tail_slot]   <= s_len;
      first_mem[tail_slot] <= s_first;
      last_mem[tail_slot]  <= s_last;
      acc_mem[tail_slot]   <= s_acc;
      tag_mem[tail_slot]   <= s_tag;
    end
  end

  generate
    if (QP_ORDER == 0) begin : g_in_order
      reg  [PTR_W-1:0] tail_reg;
      reg  [PTR_W-1:0] iss_reg;
      reg  [PTR_W-1:0] head_reg;
      wire [PTR_W-1:0] used = tail_reg - head_reg;
      wire [PTR_W-1:0] unissued = tail_reg - iss_reg;

      // The lookup pipeline is shared by four clients: at most ISS_MAX requests of a client
      // wait for it.
      assign s_ready     = (used != DEPTH[PTR_W-1:0]) && (unissued < ISS_MAX[PTR_W-1:0]);
      assign push        = s_valid && s_ready;
      assign tail_slot   = tail_reg[SLOT_W-1:0];
      assign m_iss_valid = (iss_reg != tail_reg);
      assign m_iss_slot  = iss_reg[SLOT_W-1:0];
      assign m_head_slot = head_reg[SLOT_W-1:0];
      assign m_cand      = {DEPTH{1'b0}};
      assign m_rel_next  = {SLOT_W{1'b0}};

      always @(posedge clk) begin
        if (rst) begin
          tail_reg <= {PTR_W{1'b0}};
          iss_reg  <= {PTR_W{1'b0}};
          head_reg <= {PTR_W{1'b0}};
        end else begin
          if (push) tail_reg <= tail_reg + 1'b1;
          if (s_iss_take) iss_reg <= iss_reg + 1'b1;
          if (s_pop) head_reg <= head_reg + 1'b1;
        end
      end

      // Placement clients keep no walk state (their consumers wait in client order anyway).
      assign m_wq_walk = 1'b0;
      assign m_wq_qid  = {QID_W{1'b0}};

      /* verilator lint_off UNUSEDSIGNAL */
      // In request order the head is the released entry and no packet counts are kept.
      wire unused_in_order = ^{s_cm_valid, s_cm_slot, s_pop_slot, s_wk_valid, s_wk_slot, s_wq_qid};
      /* verilator lint_on UNUSEDSIGNAL */
    end else begin : g_qp_order
      localparam integer IC_W = $clog2(ISS_MAX + 1);
      wire                 fl_valid;
      wire    [  IC_W-1:0] iq_count;
      wire                 iq_ready;
      // Per-entry order state (control, reset): live (accepted, not released), youngest live
      // entry of its queue, predecessor pending, packet closed (its last entry accepted).
      reg     [ DEPTH-1:0] live_reg;
      reg     [ DEPTH-1:0] qtail_reg;
      reg     [ DEPTH-1:0] haspred_reg;
      reg     [ DEPTH-1:0] closed_reg;
      reg     [SLOT_W-1:0] pred_mem                     [0:DEPTH-1];
      reg     [SLOT_W-1:0] pkh_mem                      [0:DEPTH-1];
      reg     [  SLOT_W:0] pcnt_reg                     [0:DEPTH-1];
      reg     [SLOT_W-1:0] open_reg;
      // Next entry of the same packet, and the packet's latest entry
      reg     [SLOT_W-1:0] nxt_mem                      [0:DEPTH-1];
      reg     [SLOT_W-1:0] last_reg;
      wire    [SLOT_W-1:0] pkt_head;
      wire    [SLOT_W-1:0] cm_head = pkh_mem[s_cm_slot];
      wire    [ DEPTH-1:0] match;
      reg     [SLOT_W-1:0] match_idx;
      integer              km;
      integer              kl;
      integer              kc;

      assign s_ready     = fl_valid && (iq_count < ISS_MAX[IC_W-1:0]);
      assign push        = s_valid && s_ready;
      assign pkt_head    = s_first ? tail_slot : open_reg;
      assign m_head_slot = {SLOT_W{1'b0}};
      assign m_rel_next  = nxt_mem[s_rel_slot];

      // The free count and the sweep flag are not needed: alloc_valid is the room check.
      /* verilator lint_off PINCONNECTEMPTY */
      omr_free_list #(
          .DEPTH     (DEPTH),
          .FLOP_DEPTH(DEPTH)
      ) u_free (
          .clk        (clk),
          .rst        (rst),
          .alloc_valid(fl_valid),
          .alloc_ready(push),
          .alloc_idx  (tail_slot),
          .free_valid (s_pop),
          .free_idx   (s_pop_slot),
          .free_count (),
          .init_done  ()
      );
      /* verilator lint_on PINCONNECTEMPTY */

      // Entries in acceptance order for the lookup pipeline. At most ISS_MAX are held.
      omr_sync_fifo #(
          .WIDTH(SLOT_W),
          .DEPTH(ISS_MAX)
      ) u_iss (
          .clk    (clk),
          .rst    (rst),
          .s_valid(push),
          .s_ready(iq_ready),
          .s_data (tail_slot),
          .m_valid(m_iss_valid),
          .m_ready(s_iss_take),
          .m_data (m_iss_slot),
          .count  (iq_count)
      );

      // The youngest live entry of the new request's queue; an entry released in this cycle
      // is no predecessor.
      genvar i;
      for (i = 0; i < DEPTH; i = i + 1) begin : g_match
        assign match[i] = live_reg[i] && qtail_reg[i] && (qid_mem[i] == s_qid) &&
            !(s_pop && s_pop_slot == i[SLOT_W-1:0]);
        assign m_cand[i] = live_reg[i] && first_mem[i] && !haspred_reg[i] && closed_reg[i] &&
            (pcnt_reg[i] == {(SLOT_W + 1) {1'b0}});
      end

      // At most one entry matches: the OR of the indices of the matching entries is its index.
      always @* begin
        match_idx = {SLOT_W{1'b0}};
        for (km = 0; km < DEPTH; km = km + 1) begin
          if (match[km]) match_idx = match_idx | km[SLOT_W-1:0];
        end
      end

      // Predecessor, packet head and the link to the packet's next entry (datapath).
      always @(posedge clk) begin
        if (push) begin
          pred_mem[tail_slot] <= match_idx;
          pkh_mem[tail_slot]  <= pkt_head;
        end
        if (push && !s_first) begin
          nxt_mem[last_reg] <= tail_slot;
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          open_reg <= {SLOT_W{1'b0}};
          last_reg <= {SLOT_W{1'b0}};
        end else if (push) begin
          if (s_first) open_reg <= tail_slot;
          last_reg <= tail_slot;
        end
      end

      // Live, queue-tail and predecessor flags
      always @(posedge clk) begin
        if (rst) begin
          live_reg    <= {DEPTH{1'b0}};
          qtail_reg   <= {DEPTH{1'b0}};
          haspred_reg <= {DEPTH{1'b0}};
        end else begin
          for (kl = 0; kl < DEPTH; kl = kl + 1) begin
            if (s_pop && s_pop_slot == kl[SLOT_W-1:0]) begin
              live_reg[kl]  <= 1'b0;
              qtail_reg[kl] <= 1'b0;
            end
            if (s_pop && haspred_reg[kl] && pred_mem[kl] == s_pop_slot) begin
              haspred_reg[kl] <= 1'b0;
            end
            if (push && match[kl]) begin
              qtail_reg[kl] <= 1'b0;
            end
          end
          if (push) begin
            live_reg[tail_slot]    <= 1'b1;
            qtail_reg[tail_slot]   <= 1'b1;
            haspred_reg[tail_slot] <= |match;
          end
        end
      end

      // Packet counts at the packet's first entry: +1 per accepted entry, -1 per commit.
      always @(posedge clk) begin
        if (rst) begin
          closed_reg <= {DEPTH{1'b0}};
          for (kc = 0; kc < DEPTH; kc = kc + 1) pcnt_reg[kc] <= {(SLOT_W + 1) {1'b0}};
        end else begin
          for (kc = 0; kc < DEPTH; kc = kc + 1) begin
            if (push && s_first && tail_slot == kc[SLOT_W-1:0]) begin
              pcnt_reg[kc]   <= {{SLOT_W{1'b0}}, 1'b1};
              closed_reg[kc] <= s_last;
            end else begin
              pcnt_reg[kc] <= pcnt_reg[kc] +
                  {{SLOT_W{1'b0}}, push && pkt_head == kc[SLOT_W-1:0]} -
                  {{SLOT_W{1'b0}}, s_cm_valid && cm_head == kc[SLOT_W-1:0]};
              if (push && s_last && pkt_head == kc[SLOT_W-1:0]) closed_reg[kc] <= 1'b1;
            end
          end
        end
      end

      // Walk state: set when the pipeline queues a walk for the entry (P5), cleared by the
      // entry's commit (a walk's fill that needs a page walk next queues it again instead of
      // committing) and by its release. P5 holds one operation, so a set and a commit never
      // name the same entry in one cycle.
      reg     [DEPTH-1:0] wait_reg;
      reg     [QID_W-1:0] wq_qid_reg;
      reg                 wq_walk_reg;
      reg     [QID_W-1:0] wq_ans_reg;
      wire    [DEPTH-1:0] wq_hit;
      integer             kw;

      always @(posedge clk) begin
        if (rst) begin
          wait_reg <= {DEPTH{1'b0}};
        end else begin
          for (kw = 0; kw < DEPTH; kw = kw + 1) begin
            if (s_wk_valid && s_wk_slot == kw[SLOT_W-1:0]) begin
              wait_reg[kw] <= 1'b1;
            end else if ((s_cm_valid && s_cm_slot == kw[SLOT_W-1:0]) ||
                         (s_pop && s_pop_slot == kw[SLOT_W-1:0])) begin
              wait_reg[kw] <= 1'b0;
            end
          end
        end
      end

      for (i = 0; i < DEPTH; i = i + 1) begin : g_wq
        assign wq_hit[i] = wait_reg[i] && (qid_mem[i] == wq_qid_reg);
      end

      // The query is registered on entry and the answer on exit (a compare per entry and a
      // DEPTH-input OR in between).
      always @(posedge clk) begin
        if (rst) begin
          wq_qid_reg  <= {QID_W{1'b0}};
          wq_walk_reg <= 1'b0;
          wq_ans_reg  <= {QID_W{1'b0}};
        end else begin
          wq_qid_reg  <= s_wq_qid;
          wq_walk_reg <= |wq_hit;
          wq_ans_reg  <= wq_qid_reg;
        end
      end

      assign m_wq_walk = wq_walk_reg;
      assign m_wq_qid  = wq_ans_reg;

      /* verilator lint_off UNUSEDSIGNAL */
      // The issue queue holds at most ISS_MAX entries, which its count limits.
      wire unused_qp_order = iq_ready;
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // Read ports
  assign m_rd_pd     = pd_mem[s_rd_slot];
  assign m_rd_key    = key_mem[s_rd_slot];
  assign m_rd_va     = va_mem[s_rd_slot];
  assign m_rd_len    = len_mem[s_rd_slot];
  assign m_rd_acc    = acc_mem[s_rd_slot];
  assign m_rel_qid   = qid_mem[s_rel_slot];
  assign m_rel_first = first_mem[s_rel_slot];
  assign m_rel_last  = last_mem[s_rel_slot];
  assign m_rel_tag   = tag_mem[s_rel_slot];

endmodule
