// omr_ctx_park: per-set parking of context cache requests that cannot be decided yet.
// Function: a parked request waits in the logical queue of its set in an omr_dmq, so a request
//   parked on one set never waits behind another set's. A park record per set (1R1W RAM, read
//   in A with the tag RAM, written in U, the write of the previous cycle bypassed) counts the
//   set's parked requests and tracks up to PQ distinct parked qids with their counts; past PQ
//   the set is marked overflowed and every request of it parks until its queue is empty. U
//   learns whether an older request of its qid is parked (match) and whether the set has
//   parked requests (busy: a new allocation in the set parks behind them). A set is re-tried
//   after a wake of its own: a drain of one of its lines ended, a write-back of one of its
//   qids completed, or its previous head left. The head is read by a peek into the candidate
//   FIFO and offered to the arbiter; U pops it (a dequeue) or leaves it parked. One head per
//   set is in flight; heads of different sets are in flight together.
// Latency: a head reaches the arbiter 3 cycles after its wake at the earliest (wake register,
//   peek 2 cycles); after a pop the next head of the set is offered 4 cycles later.
// Handshakes: push, pop and re-park from U never wait: the queue has a slot for every ROB
//   entry and every parked request holds one. The dequeue of a popped head is issued from a
//   register in the next cycle and always takes the dmq read slot; peeks wait for it.
`include "omr_defs.vh"

module omr_ctx_park #(
    parameter QID_W = 15,
    parameter SET_W = 7,
    parameter ROB_W = 8,
    parameter PQ    = 4
) (
    input  wire                     clk,          // clock
    input  wire                     rst,          // synchronous reset, active high
    // A stage: request granted this cycle
    input  wire                     a_valid,      // a request is granted
    input  wire [        SET_W-1:0] a_set,        // its set
    // U stage
    input  wire                     u_valid,      // a request is in U
    input  wire [        QID_W-1:0] u_qid,        // its qid
    input  wire                     u_is_head,    // it is a re-tried head
    output wire                     match,        // an older request of u_qid is parked
    output wire                     busy,         // the set of u_qid has parked requests
    input  wire                     push,         // park the request in U
    input  wire                     pop,          // the re-tried head in U was decided
    input  wire                     repark,       // the re-tried head in U stays parked
    input  wire [`OMR_CTX_OP_W-1:0] in_op,        // fields of the request in U
    input  wire [              2:0] in_client,    // client
    input  wire [   `OMR_TAG_W-1:0] in_tag,       // tag
    input  wire [        ROB_W-1:0] in_idx,       // ROB entry
    // wake events
    input  wire                     term_valid,   // a drain ended
    input  wire [        SET_W-1:0] term_set,     // in this set
    input  wire                     wbc_valid,    // a write-back completed
    input  wire [        SET_W-1:0] wbc_set,      // of a qid in this set
    // re-try to the arbiter
    output wire                     head_req,     // a parked head asks for a lookup slot
    output wire [        QID_W-1:0] head_qid,     // its fields
    output wire [`OMR_CTX_OP_W-1:0] head_op,      // operation
    output wire [              2:0] head_client,  // client
    output wire [   `OMR_TAG_W-1:0] head_tag,     // tag
    output wire [        ROB_W-1:0] head_idx,     // ROB entry
    input  wire                     head_grant,   // the head was granted
    // status
    output wire                     init_done     // the queue's reset sweep is done
);

  localparam SETS = 1 << SET_W;
  localparam TAG_W = QID_W - SET_W;
  localparam OP_W = `OMR_CTX_OP_W;
  localparam TAG8_W = `OMR_TAG_W;
  localparam CNT_W = ROB_W + 1;
  // Park record: {overflow, count, PQ x {valid, qid tag, count}}
  localparam SLOT_W = 1 + TAG_W + CNT_W;
  localparam PR_W = 1 + CNT_W + PQ * SLOT_W;
  // Parked entry: {qid tag, op, client, tag, ROB entry}
  localparam PE_W = TAG_W + OP_W + 3 + TAG8_W + ROB_W;
  localparam CF_D = 4;
  localparam CF_CNT_W = $clog2(CF_D + 1);
  localparam CF_W = SET_W + PE_W;
  localparam DEPTH = 1 << ROB_W;

  generate
    if (PQ < 1 || PQ > 8) begin : g_bad_pq
      $error("omr_ctx_park: PQ must be 1 .. 8");
    end
    if (TAG_W < 1) begin : g_bad_tag_w
      $error("omr_ctx_park: QID_W must exceed SET_W");
    end
  endgenerate

  wire [SET_W-1:0] u_set;
  wire [TAG_W-1:0] u_qtag;
  assign u_set  = u_qid[SET_W-1:0];
  assign u_qtag = u_qid[QID_W-1:SET_W];

  // ------------------------------------------------------------------------------------------
  // Park records: read in A, written in U; the write of the previous cycle is bypassed. A set
  // whose non-empty flag is clear has an all-zero record whatever the RAM holds, so the RAM
  // needs no reset sweep.
  // ------------------------------------------------------------------------------------------
  reg  [ SETS-1:0] ne_reg;
  reg  [ SETS-1:0] ne_next;
  wire [ PR_W-1:0] pr_rdata;
  reg  [ PR_W-1:0] pr_cur;
  reg  [ PR_W-1:0] pr_new;
  wire             pr_wr;
  reg              byp_valid_reg;
  reg  [SET_W-1:0] byp_set_reg;
  reg  [ PR_W-1:0] byp_rec_reg;

  omr_ram_1r1w #(
      .WIDTH(PR_W),
      .DEPTH(SETS),
      .LANES(1)
  ) u_rec_ram (
      .clk    (clk),
      .wr_en  (pr_wr),
      .wr_mask(1'b1),
      .wr_addr(u_set),
      .wr_data(pr_new),
      .rd_en  (a_valid),
      .rd_addr(a_set),
      .rd_data(pr_rdata)
  );

  always @* begin
    pr_cur = pr_rdata;
    if (byp_valid_reg && (byp_set_reg == u_set)) begin
      pr_cur = byp_rec_reg;
    end
    if (!ne_reg[u_set]) begin
      pr_cur = {PR_W{1'b0}};
    end
  end

  assign pr_wr = push || pop;

  always @(posedge clk) begin
    if (rst) begin
      byp_valid_reg <= 1'b0;
    end else begin
      byp_valid_reg <= pr_wr;
    end
  end

  always @(posedge clk) begin
    if (pr_wr) begin
      byp_set_reg <= u_set;
      byp_rec_reg <= pr_new;
    end
  end

  // Record fields
  wire             cur_ovf;
  wire [CNT_W-1:0] cur_cnt;
  reg  [   PQ-1:0] slot_v;
  reg  [TAG_W-1:0] slot_tag        [0:PQ-1];
  reg  [CNT_W-1:0] slot_cnt        [0:PQ-1];
  reg  [   PQ-1:0] slot_hit;
  reg  [   PQ-1:0] slot_first_free;

  assign cur_ovf = pr_cur[PR_W-1];
  assign cur_cnt = pr_cur[PQ*SLOT_W+:CNT_W];

  // The first free slot is found with a running flag of the free slots below it.
  reg     free_below;
  integer j1;
  always @* begin
    free_below = 1'b0;
    for (j1 = 0; j1 < PQ; j1 = j1 + 1) begin
      slot_v[j1]          = pr_cur[j1*SLOT_W+TAG_W+CNT_W];
      slot_tag[j1]        = pr_cur[j1*SLOT_W+CNT_W+:TAG_W];
      slot_cnt[j1]        = pr_cur[j1*SLOT_W+:CNT_W];
      slot_hit[j1]        = slot_v[j1] && (slot_tag[j1] == u_qtag);
      slot_first_free[j1] = !slot_v[j1] && !free_below;
      free_below          = free_below || !slot_v[j1];
    end
  end

  wire set_parked;
  wire any_hit;
  wire any_free;

  assign set_parked = (cur_cnt != {CNT_W{1'b0}});
  assign any_hit    = |slot_hit;
  assign any_free   = |slot_first_free;
  // The re-tried head is the oldest parked request of its set: nothing parked is ahead of it.
  assign match      = u_valid && set_parked && (any_hit || cur_ovf) && !u_is_head;
  assign busy       = u_valid && set_parked && !u_is_head;

  // New record: a push counts the request in the set and in its qid's slot (a free slot is
  // taken for a new qid, else the set overflows); a pop removes it; the last pop clears all.
  // Header: {overflow, count}
  reg  [      CNT_W:0] hdr_new;
  wire [PQ*SLOT_W-1:0] slots_new;
  wire                 last_pop;

  assign last_pop = pop && (cur_cnt == {{(CNT_W - 1) {1'b0}}, 1'b1});

  always @* begin
    hdr_new = {cur_ovf, cur_cnt};
    if (push) begin
      hdr_new = {cur_ovf || (!any_hit && !any_free), cur_cnt + 1'b1};
    end
    if (pop) begin
      hdr_new = {cur_ovf, cur_cnt - 1'b1};
    end
  end

  genvar j2;
  generate
    for (j2 = 0; j2 < PQ; j2 = j2 + 1) begin : g_slot
      reg [SLOT_W-1:0] slot_new;
      always @* begin
        slot_new = pr_cur[j2*SLOT_W+:SLOT_W];
        if (push && slot_hit[j2]) begin
          slot_new[CNT_W-1:0] = slot_cnt[j2] + 1'b1;
        end
        if (push && !any_hit && slot_first_free[j2]) begin
          slot_new = {1'b1, u_qtag, {{(CNT_W - 1) {1'b0}}, 1'b1}};
        end
        if (pop && slot_hit[j2]) begin
          slot_new[CNT_W-1:0] = slot_cnt[j2] - 1'b1;
          if (slot_cnt[j2] == {{(CNT_W - 1) {1'b0}}, 1'b1}) begin
            slot_new = {SLOT_W{1'b0}};
          end
        end
      end
      assign slots_new[j2*SLOT_W+:SLOT_W] = slot_new;
    end
  endgenerate

  // The last pop of a set clears its whole record.
  always @* begin
    pr_new = last_pop ? {PR_W{1'b0}} : {hdr_new, slots_new};
  end

  always @* begin
    ne_next = ne_reg;
    // A push leaves the set non-empty; only its last pop empties it.
    if (pr_wr) begin
      ne_next[u_set] = !last_pop;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Queues of parked requests, one per set
  // ------------------------------------------------------------------------------------------
  wire             peek_valid;
  wire             peek_ready;
  wire [SET_W-1:0] peek_set;
  wire             m_peek_valid;
  wire             m_peek_empty;
  wire [SET_W-1:0] m_peek_set;
  wire [ PE_W-1:0] m_peek_data;
  reg              deq_pend_reg;
  reg  [SET_W-1:0] deq_set_reg;
  wire             dmq_init_done;
  // The dequeue of a popped head only removes it (its fields were peeked); the dequeue
  // response, the free count and the enqueue ready (a slot per ROB entry) are not needed.
  // The bound checker reads enq_ready, deq_ready and m_peek_empty.
  /* verilator lint_off UNUSEDSIGNAL */
  wire             enq_ready;
  wire             deq_ready;
  wire             m_deq_valid;
  wire             m_deq_empty;
  wire [SET_W-1:0] m_deq_set;
  wire [ PE_W-1:0] m_deq_data;
  wire [  ROB_W:0] free_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (rst) begin
      deq_pend_reg <= 1'b0;
    end else begin
      deq_pend_reg <= pop;
    end
  end

  always @(posedge clk) begin
    if (pop) begin
      deq_set_reg <= u_set;
    end
  end

  omr_dmq #(
      .NUM_Q(SETS),
      .DEPTH(DEPTH),
      .WIDTH(PE_W)
  ) u_queues (
      .clk         (clk),
      .rst         (rst),
      .s_enq_valid (push),
      .s_enq_ready (enq_ready),
      .s_enq_qid   (u_set),
      .s_enq_data  ({u_qtag, in_op, in_client, in_tag, in_idx}),
      .s_deq_valid (deq_pend_reg),
      .s_deq_ready (deq_ready),
      .s_deq_qid   (deq_set_reg),
      .m_deq_valid (m_deq_valid),
      .m_deq_data  (m_deq_data),
      .m_deq_qid   (m_deq_set),
      .m_deq_empty (m_deq_empty),
      .s_peek_valid(peek_valid),
      .s_peek_ready(peek_ready),
      .s_peek_qid  (peek_set),
      .m_peek_valid(m_peek_valid),
      .m_peek_data (m_peek_data),
      .m_peek_qid  (m_peek_set),
      .m_peek_empty(m_peek_empty),
      .free_count  (free_count),
      .init_done   (dmq_init_done)
  );

  // ------------------------------------------------------------------------------------------
  // Wake, in-flight flags and the choice of the next set to re-try
  // ------------------------------------------------------------------------------------------
  reg  [    SETS-1:0] wake_reg;
  reg  [    SETS-1:0] wake_next;
  reg  [    SETS-1:0] infl_reg;
  reg  [    SETS-1:0] infl_next;
  reg  [    SETS-1:0] ev_vec;
  reg  [         1:0] pk_pipe_reg;
  wire [CF_CNT_W-1:0] cf_count;
  wire                pk_room;
  wire                pk_go;
  wire [    SETS-1:0] pk_grant;
  wire [   SET_W-1:0] pk_idx;
  wire                u_head_done;

  assign u_head_done = u_is_head && (pop || repark);

  integer s1;
  always @* begin
    for (s1 = 0; s1 < SETS; s1 = s1 + 1) begin
      ev_vec[s1] = (term_valid && (term_set == s1[SET_W-1:0])) ||
          (wbc_valid && (wbc_set == s1[SET_W-1:0])) || (pop && (u_set == s1[SET_W-1:0]));
    end
  end

  // A wake is kept while the set has parked requests and until its head is peeked; a wake
  // that arrives while the head is in flight causes one more try after it returns.
  integer s2;
  always @* begin
    for (s2 = 0; s2 < SETS; s2 = s2 + 1) begin
      wake_next[s2] = ev_vec[s2] || (wake_reg[s2] && ne_reg[s2] && !(pk_go && pk_grant[s2]));
      infl_next[s2] = (infl_reg[s2] && !(u_head_done && (u_set == s2[SET_W-1:0]))) ||
          (pk_go && pk_grant[s2]);
    end
  end

  // Room in the candidate FIFO for every peek in flight; no peek while a dequeue is issued.
  assign pk_room = ({1'b0, cf_count} + {{(CF_CNT_W - 1) {1'b0}}, pk_pipe_reg[0]} +
                    {{(CF_CNT_W - 1) {1'b0}}, pk_pipe_reg[1]}) < CF_D[CF_CNT_W:0];

  omr_rr_arb #(
      .N(SETS)
  ) u_set_arb (
      .clk      (clk),
      .rst      (rst),
      .req      (ne_reg & wake_reg & ~infl_reg & {SETS{pk_room && !deq_pend_reg}}),
      .grant    (pk_grant),
      .grant_idx(pk_idx),
      .accept   (pk_go)
  );

  assign peek_valid = |pk_grant;
  assign peek_set   = pk_idx;
  assign pk_go      = peek_valid && peek_ready;

  always @(posedge clk) begin
    if (rst) begin
      ne_reg      <= {SETS{1'b0}};
      wake_reg    <= {SETS{1'b0}};
      infl_reg    <= {SETS{1'b0}};
      pk_pipe_reg <= 2'b00;
    end else begin
      ne_reg      <= ne_next;
      wake_reg    <= wake_next;
      infl_reg    <= infl_next;
      pk_pipe_reg <= {pk_pipe_reg[0], pk_go};
    end
  end

  // ------------------------------------------------------------------------------------------
  // Candidate FIFO of peeked heads, offered to the arbiter. A peek result is offered in its own
  // cycle while the FIFO is empty (its fields come from the dmq output registers) and enters
  // the FIFO only if it is not granted then.
  // ------------------------------------------------------------------------------------------
  wire [CF_W-1:0] cf_m_data;
  wire [CF_W-1:0] cf_s_data;
  wire [CF_W-1:0] head_data;
  wire            cf_m_valid;
  wire            pk_out;
  wire            pk_direct;
  // Space is reserved before the peek; only the bound checker reads s_ready.
  /* verilator lint_off UNUSEDSIGNAL */
  wire            cf_s_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pk_out    = m_peek_valid && !m_peek_empty;
  assign pk_direct = pk_out && !cf_m_valid;
  assign cf_s_data = {m_peek_set, m_peek_data};

  omr_sync_fifo #(
      .WIDTH(CF_W),
      .DEPTH(CF_D)
  ) u_cand_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(pk_out && !(pk_direct && head_grant)),
      .s_ready(cf_s_ready),
      .s_data (cf_s_data),
      .m_valid(cf_m_valid),
      .m_ready(head_grant && cf_m_valid),
      .m_data (cf_m_data),
      .count  (cf_count)
  );

  assign head_req    = cf_m_valid || pk_direct;
  assign head_data   = cf_m_valid ? cf_m_data : cf_s_data;

  assign head_idx    = head_data[0+:ROB_W];
  assign head_tag    = head_data[ROB_W+:TAG8_W];
  assign head_client = head_data[ROB_W+TAG8_W+:3];
  assign head_op     = head_data[ROB_W+TAG8_W+3+:OP_W];
  assign head_qid    = {head_data[ROB_W+TAG8_W+3+OP_W+:TAG_W], head_data[PE_W+:SET_W]};
  assign init_done   = dmq_init_done;

endmodule
