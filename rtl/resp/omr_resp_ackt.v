// omr_resp_ackt: responder ACK coalescing timer and ACK output queue.
// Function: takes the tail's ACK and NAK header descriptors (send now) and the ACKs of
//   accepted packets that the count did not acknowledge (hold). A held ACK waits in one of
//   HOLD_N entries, one per queue, replaced by each newer held ACK of its queue (newest
//   in-order PSN and MSN); the entry's timer starts with its first held ACK. An expired entry
//   (cfg_ack_timer core cycles) goes before every other source, the oldest first; it is dropped
//   when an ACK of its queue is sent now (that ACK is newer); a NAK of its queue is sent one
//   cycle after the entry, so ACKs and NAKs of a queue leave in packet order. A held ACK that
//   finds no entry is sent now. The refusal-NAK input (rf) is tied off by omr_resp.
// Latency: a send-now descriptor is on m_ one cycle after it is taken. A held entry leaves
//   within max(cfg_ack_timer, HOLD_N - 1) cycles of its first held ACK in which the output
//   queue has room (cfg_ack_timer unchanged meanwhile; else its largest value + HOLD_N - 1).
// Handshakes: s_valid/s_ready in (s_ready is low while the output queue is full, while an
//   expired entry leaves, or for one cycle while a NAK waits for the held ACK of its queue);
//   s_valid may depend on s_ready (the tail offers only what is taken), so the held ACK ahead
//   of a NAK leaves on s_pend, the tail's head waiting with s_hold, s_nak and s_qid valid;
//   m_valid/m_ready out, registered; s_rf valid/ready, below every other source.
`include "omr_defs.vh"

module omr_resp_ackt #(
    parameter integer QID_W  = 15,  // queue index width
    parameter integer HOLD_N = 8    // held ACK entries
) (
    input  wire                 clk,            // clock
    input  wire                 rst,            // synchronous reset, active high
    // ACK descriptors from the tail
    input  wire                 s_pend,         // a descriptor waits at the tail's head
    input  wire                 s_valid,        // descriptor offered (with s_pend)
    output wire                 s_ready,        // taken
    input  wire                 s_hold,         // 1: coalesced ACK to hold; 0: send now
    input  wire                 s_nak,          // a send-now descriptor with a NAK syndrome
    input  wire [    QID_W-1:0] s_qid,          // queue
    input  wire [`OMR_HD_W-1:0] s_desc,         // header descriptor
    // refusal NAKs of the read-request table
    input  wire                 s_rf_valid,     // descriptor offered
    output wire                 s_rf_ready,     // taken
    input  wire [`OMR_HD_W-1:0] s_rf_desc,      // header descriptor
    // configuration
    input  wire [         15:0] cfg_ack_timer,  // core cycles a held ACK may wait
    // ACK descriptors to the TX frame builder
    output wire                 m_valid,        // descriptor offered
    input  wire                 m_ready,        // taken
    output wire [`OMR_HD_W-1:0] m_desc,         // header descriptor
    // events
    output wire                 ev_held,        // a held ACK was sent (timer or no entry)
    output wire                 ev_timer        // a held entry was sent by its timer
);

  localparam integer HD_W = `OMR_HD_W;
  localparam integer HI_W = (HOLD_N > 1) ? $clog2(HOLD_N) : 1;

  generate
    if (HOLD_N < 1 || HOLD_N > 32) begin : g_bad_hold_n
      $error("omr_resp_ackt: HOLD_N must be 1 to 32");
    end
  endgenerate

  // ------------------------------------------------------------------------------------------
  // Entries and the free-running cycle count that times them.
  // ------------------------------------------------------------------------------------------
  reg [HOLD_N-1:0] vld_reg;
  reg [HOLD_N-1:0] exp_reg;
  reg [ QID_W-1:0] qid_reg [0:HOLD_N-1];
  reg [      15:0] t0_reg  [0:HOLD_N-1];
  reg [  HD_W-1:0] desc_reg[0:HOLD_N-1];
  reg [      15:0] now_reg;

  always @(posedge clk) begin
    if (rst) begin
      now_reg <= 16'd0;
    end else begin
      now_reg <= now_reg + 16'd1;
    end
  end

  // Lookup of the offered queue (at most one entry per queue) and the first free entry.
  reg     [HOLD_N-1:0] hit;
  reg     [  HI_W-1:0] hit_idx;
  reg     [  HI_W-1:0] free_idx;
  reg                  free_any;
  reg     [  HI_W-1:0] exp_idx;
  wire                 exp_any;

  integer              i;
  integer              j;
  integer              k;
  always @* begin
    hit     = {HOLD_N{1'b0}};
    hit_idx = {HI_W{1'b0}};
    for (i = 0; i < HOLD_N; i = i + 1) begin
      if (vld_reg[i] && (qid_reg[i] == s_qid)) begin
        hit[i]  = 1'b1;
        hit_idx = i[HI_W-1:0];
      end
    end
  end

  always @* begin
    free_any = 1'b0;
    free_idx = {HI_W{1'b0}};
    for (j = HOLD_N - 1; j >= 0; j = j - 1) begin
      if (!vld_reg[j]) begin
        free_any = 1'b1;
        free_idx = j[HI_W-1:0];
      end
    end
  end

  // Age matrix: old_reg[a * HOLD_N + b] is set when entry a was allocated before entry b
  // (both valid). Expiry keeps allocation order (an older entry has waited longer), so the
  // oldest expired entry goes first and no entry waits behind one that expired after it. The
  // oldest is one-hot among the expired entries.
  reg  [HOLD_N*HOLD_N-1:0] old_reg;
  wire [       HOLD_N-1:0] exp_sel;

  genvar ga;
  genvar gb;
  generate
    for (gb = 0; gb < HOLD_N; gb = gb + 1) begin : g_sel
      wire [HOLD_N-1:0] older;
      for (ga = 0; ga < HOLD_N; ga = ga + 1) begin : g_col
        assign older[ga] = exp_reg[ga] && old_reg[ga*HOLD_N+gb];
      end
      assign exp_sel[gb] = exp_reg[gb] && !(|older);
    end
  endgenerate

  assign exp_any = |exp_reg;

  always @* begin
    exp_idx = {HI_W{1'b0}};
    for (k = 0; k < HOLD_N; k = k + 1) begin
      if (exp_sel[k]) begin
        exp_idx = exp_idx | k[HI_W-1:0];
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // One push into the output queue per cycle: the oldest expired entry first, then the held
  // entry of a NAK's queue, then the offered descriptor, then a refusal. The timer first bounds
  // a held ACK's wait by the entries alone (at most HOLD_N - 1 ahead of it) whatever the tail
  // sends; it costs the tail at most one cycle per expired entry, and the output takes one push
  // per cycle either way.
  // ------------------------------------------------------------------------------------------
  wire            o_ready;
  wire            hit_any;
  wire            nak_wait;
  wire            in_push;
  wire            in_hold;
  wire            tm_push;
  wire            tm_new;
  wire            nw_push;
  wire            rf_push;
  wire            o_push;
  wire [HD_W-1:0] o_data;

  assign hit_any = |hit;
  // A NAK whose queue has a held ACK: the held ACK goes first, the NAK next cycle. It is
  // decided on s_pend: the tail offers s_valid only while s_ready is high, and s_ready is low
  // while the held ACK is there.
  assign nak_wait = s_pend && !s_hold && s_nak && hit_any;
  assign tm_push = o_ready && exp_any;
  assign nw_push = o_ready && !exp_any && nak_wait;
  // Offered descriptors that go to the output: send-now, and held ACKs that find no entry.
  assign in_push = s_valid && !nak_wait && (!s_hold || (!hit_any && !free_any));
  assign in_hold = s_valid && s_hold && (hit_any || free_any);
  // A held ACK of the expired entry that leaves in this cycle leaves in its place (it is the
  // newer ACK of the same queue) instead of updating the entry.
  assign tm_new = tm_push && in_hold && hit_any && (hit_idx == exp_idx);
  // s_ready does not depend on s_valid (the tail's go depends on s_ready).
  assign s_ready = s_hold ? (hit_any || free_any || (o_ready && !exp_any)) :
      (o_ready && !exp_any && !(s_nak && hit_any));
  assign s_rf_ready = o_ready && !exp_any && !in_push && !nak_wait;
  assign rf_push = s_rf_valid && s_rf_ready;
  assign o_push = tm_push || nw_push || (o_ready && !exp_any && in_push) || rf_push;
  assign o_data = tm_push ? (tm_new ? s_desc : desc_reg[exp_idx]) :
      nak_wait ? desc_reg[hit_idx] : in_push ? s_desc : s_rf_desc;

  // Entry updates.
  wire [HOLD_N-1:0] clr;
  wire [HOLD_N-1:0] alloc;
  wire [HOLD_N-1:0] upd;

  genvar e;
  generate
    for (e = 0; e < HOLD_N; e = e + 1) begin : g_ent
      wire [15:0] elapsed;

      assign elapsed = now_reg - t0_reg[e];
      // A send-now ACK of the queue supersedes the entry; a NAK's queue entry and an expired
      // entry leave through the output.
      assign clr[e]   = (in_push && o_ready && !exp_any && !s_hold && hit[e]) ||
          (nw_push && hit[e]) || (tm_push && exp_sel[e]);
      assign alloc[e] = in_hold && !hit_any && (free_idx == e);
      assign upd[e] = in_hold && (hit[e] || alloc[e]) && !(tm_push && exp_sel[e]);

      always @(posedge clk) begin
        if (rst) begin
          vld_reg[e] <= 1'b0;
          exp_reg[e] <= 1'b0;
        end else begin
          if (alloc[e]) begin
            vld_reg[e] <= 1'b1;
          end else if (clr[e]) begin
            vld_reg[e] <= 1'b0;
          end
          // Expiry is sticky, so an entry whose output waits longer than the count wraps
          // still leaves; it is computed one cycle ahead and cleared with its entry.
          exp_reg[e] <= vld_reg[e] && !clr[e] && !alloc[e] &&
              (exp_reg[e] || (elapsed >= cfg_ack_timer));
        end
      end

      always @(posedge clk) begin
        if (alloc[e]) begin
          qid_reg[e] <= s_qid;
          t0_reg[e]  <= now_reg;
        end
        if (upd[e]) begin
          desc_reg[e] <= s_desc;
        end
      end
    end
  endgenerate

  // An allocated entry is younger than every other entry.
  generate
    for (ga = 0; ga < HOLD_N; ga = ga + 1) begin : g_age_row
      for (gb = 0; gb < HOLD_N; gb = gb + 1) begin : g_age_col
        always @(posedge clk) begin
          if (rst) begin
            old_reg[ga*HOLD_N+gb] <= 1'b0;
          end else if (alloc[gb] && ga != gb) begin
            old_reg[ga*HOLD_N+gb] <= 1'b1;
          end else if (alloc[ga]) begin
            old_reg[ga*HOLD_N+gb] <= 1'b0;
          end
        end
      end
    end
  endgenerate

  // ------------------------------------------------------------------------------------------
  // Output queue, registered.
  // ------------------------------------------------------------------------------------------
  wire [1:0] o_count;

  omr_sync_fifo #(
      .WIDTH(HD_W),
      .DEPTH(2)
  ) u_out (
      .clk    (clk),
      .rst    (rst),
      .s_valid(o_push),
      .s_ready(o_ready),
      .s_data (o_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_desc),
      .count  (o_count)
  );

  assign ev_held  = (o_ready && !exp_any && in_push && s_hold) || tm_push;
  assign ev_timer = tm_push;

  // The entries' queues side by side, for the bound checker.
  wire [QID_W*HOLD_N-1:0] qid_flat;

  generate
    for (e = 0; e < HOLD_N; e = e + 1) begin : g_flat
      assign qid_flat[e*QID_W+:QID_W] = qid_reg[e];
    end
  endgenerate

  /* verilator lint_off UNUSEDSIGNAL */
  // The output count is not needed: s_ready of the output queue is registered. qid_flat is
  // read only by the bound checker.
  wire unused_ackt;
  assign unused_ackt = &{1'b0, o_count, qid_flat};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
