// omr_seg_wake: wake tick of the segmenter's no-tokens reports.
// Function: a report with reason TOKENS gets the tick at which its queue's bucket holds the
//   stopped packet's tokens, wake = tick + ceil(tok_def / rate) (tick: the refill's, tok_def:
//   tokens short, 1 to 2^FLEN_W - 1; rate: TOKEN_RATE, not zero), computed without a divide
//   by restoring shift-and-subtract, two quotient bits per stage (a 17-bit compare and subtract
//   each), then one add with the remainder's carry (the ceiling). Other reports pass by.
// Latency: a TOKENS report is offered 8 cycles after it is taken (7 divide stages, the add
//   into the result FIFO, its output register); another report in the cycle it is offered
//   when no result waits (a waiting result goes first).
// Handshakes: valid/ready on s_rpt and m_rpt. The divide pipeline never stalls: a TOKENS
//   report is taken only while the 4-entry FIFO of waiting report fields has room, and every
//   report in the pipeline or the result FIFO holds an entry there, so the result FIFO never
//   overflows. Reports of different queues may leave out of order (a queue has at most one
//   report outstanding).
`include "omr_defs.vh"
module omr_seg_wake #(
    parameter QID_W = 15
) (
    input  wire                   clk,            // clock
    input  wire                   rst,            // synchronous reset, active high
    // reports from the slots' report register
    input  wire                   s_rpt_valid,    // report valid
    output wire                   s_rpt_ready,    // taken
    input  wire [      QID_W-1:0] s_rpt_qid,      // queue
    input  wire [ `OMR_IDX_W-1:0] s_rpt_ci,       // new consumer index
    input  wire [`OMR_MLEN_W-1:0] s_rpt_bytes,    // frame bytes sent
    input  wire [            7:0] s_rpt_pkts,     // packets sent
    input  wire [ `OMR_RPT_W-1:0] s_rpt_reason,   // reason
    input  wire [`OMR_FLEN_W-1:0] s_rpt_tok_def,  // tokens short (reason TOKENS)
    input  wire [           15:0] s_rpt_rate,     // TOKEN_RATE (reason TOKENS)
    input  wire [           15:0] s_rpt_tick,     // tick of the refill (reason TOKENS)
    // reports to the scheduler
    output wire                   m_rpt_valid,    // report valid
    input  wire                   m_rpt_ready,    // taken
    output wire [      QID_W-1:0] m_rpt_qid,      // queue
    output wire [ `OMR_IDX_W-1:0] m_rpt_ci,       // new consumer index
    output wire [`OMR_MLEN_W-1:0] m_rpt_bytes,    // frame bytes sent
    output wire [            7:0] m_rpt_pkts,     // packets sent
    output wire [ `OMR_RPT_W-1:0] m_rpt_reason,   // reason
    output wire [           15:0] m_rpt_wake      // wake tick (reason TOKENS)
);

  localparam N_W = `OMR_FLEN_W;  // dividend bits: quotient bits, one per step
  localparam D_W = 16;  // divisor (TOKEN_RATE) bits
  localparam T_W = 16;  // tick bits
  localparam PER = 2;  // steps per stage
  localparam NST = (N_W + PER - 1) / PER;  // divide stages
  localparam F_DEPTH = 4;
  localparam F_CW = $clog2(F_DEPTH + 1);
  localparam RPT_W = QID_W + `OMR_IDX_W + `OMR_MLEN_W + 8 + `OMR_RPT_W;

  generate
    if (QID_W < 1 || QID_W > `OMR_QIDF_W) begin : g_bad_qid_w
      $error("omr_seg_wake: QID_W must be 1 to 16");
    end
    if (N_W >= T_W - 1) begin : g_bad_n_w
      $error("omr_seg_wake: the wait must stay below 2^15 ticks (serial tick compare)");
    end
  endgenerate

  // ------------------------------------------------------------------------------------------
  // Admission.
  // ------------------------------------------------------------------------------------------
  wire             is_tok;
  wire             tok_take;
  wire [ F_CW-1:0] side_count;
  wire             side_ready;
  wire             side_valid;
  wire [RPT_W-1:0] side_data;
  wire             res_valid;
  wire             res_ready;
  wire [  T_W-1:0] res_data;
  wire [ F_CW-1:0] res_count;
  wire             res_push;
  wire [  T_W-1:0] res_wake;
  wire             out_pop;
  wire             sel_res;
  reg              byp_lock_reg;

  assign is_tok      = (s_rpt_reason == `OMR_RPT_TOKENS);
  assign tok_take    = s_rpt_valid && is_tok && (side_count < F_DEPTH[F_CW-1:0]);
  // A waiting result leaves before a report that passes by, except that a report passing by
  // that was offered and not taken stays offered until it is taken (channel rule).
  assign sel_res     = res_valid && !byp_lock_reg;
  assign s_rpt_ready = is_tok ? tok_take : (!sel_res && m_rpt_ready);
  assign out_pop     = sel_res && m_rpt_ready;

  always @(posedge clk) begin
    if (rst) begin
      byp_lock_reg <= 1'b0;
    end else begin
      byp_lock_reg <= !sel_res && s_rpt_valid && !is_tok && !m_rpt_ready;
    end
  end

  // Report fields of the TOKENS reports in the pipeline or the result FIFO, in order.
  omr_sync_fifo #(
      .WIDTH(RPT_W),
      .DEPTH(F_DEPTH)
  ) u_side (
      .clk    (clk),
      .rst    (rst),
      .s_valid(tok_take),
      .s_ready(side_ready),
      .s_data ({s_rpt_qid, s_rpt_ci, s_rpt_bytes, s_rpt_pkts, s_rpt_reason}),
      .m_valid(side_valid),
      .m_ready(out_pop),
      .m_data (side_data),
      .count  (side_count)
  );

  // ------------------------------------------------------------------------------------------
  // Restoring division, PER steps per stage: rem = {rem, next dividend bit}; if rem >= rate,
  // rem -= rate and the quotient bit is 1. The dividend's bits leave the top of nq as the
  // quotient's enter at the bottom; rem stays below the rate (16 bits).
  // ------------------------------------------------------------------------------------------
  reg           st_v  [1:NST];
  reg [N_W-1:0] st_nq [1:NST];
  reg [D_W-1:0] st_rem[1:NST];
  reg [D_W-1:0] st_div[1:NST];
  reg [T_W-1:0] st_tk [1:NST];

  // The first stage's steps run on the report itself; stages 1..NST are registers.
  genvar gs;
  generate
    for (gs = 0; gs < NST; gs = gs + 1) begin : g_div
      wire              in_v;
      wire    [N_W-1:0] in_nq;
      wire    [D_W-1:0] in_rem;
      wire    [D_W-1:0] in_div;
      wire    [T_W-1:0] in_tk;
      reg     [N_W-1:0] nq;
      reg     [  D_W:0] sh;
      reg     [D_W-1:0] rem;
      integer           j;
      if (gs == 0) begin : g_in
        assign in_v   = tok_take;
        assign in_nq  = s_rpt_tok_def;
        assign in_rem = {D_W{1'b0}};
        assign in_div = s_rpt_rate;
        assign in_tk  = s_rpt_tick;
      end else begin : g_in
        assign in_v   = st_v[gs];
        assign in_nq  = st_nq[gs];
        assign in_rem = st_rem[gs];
        assign in_div = st_div[gs];
        assign in_tk  = st_tk[gs];
      end
      always @* begin
        nq  = in_nq;
        rem = in_rem;
        sh  = {(D_W + 1) {1'b0}};
        for (j = 0; j < PER; j = j + 1) begin
          if (gs * PER + j < N_W) begin
            sh = {rem, nq[N_W-1]};
            if (sh >= {1'b0, in_div}) begin
              sh = sh - {1'b0, in_div};
              nq = {nq[N_W-2:0], 1'b1};
            end else begin
              nq = {nq[N_W-2:0], 1'b0};
            end
            rem = sh[D_W-1:0];
          end
        end
      end
      always @(posedge clk) begin
        if (rst) begin
          st_v[gs+1] <= 1'b0;
        end else begin
          st_v[gs+1] <= in_v;
        end
      end
      always @(posedge clk) begin
        if (in_v) begin
          st_nq[gs+1]  <= nq;
          st_rem[gs+1] <= rem;
          st_div[gs+1] <= in_div;
          st_tk[gs+1]  <= in_tk;
        end
      end
    end
  endgenerate

  // Ceiling: one more tick when a remainder is left.
  assign res_push = st_v[NST];
  assign res_wake = st_tk[NST] + {{(T_W - N_W) {1'b0}}, st_nq[NST]} +
      {{(T_W - 1) {1'b0}}, (st_rem[NST] != {D_W{1'b0}})};

  omr_sync_fifo #(
      .WIDTH(T_W),
      .DEPTH(F_DEPTH)
  ) u_res (
      .clk    (clk),
      .rst    (rst),
      .s_valid(res_push),
      .s_ready(res_ready),
      .s_data (res_wake),
      .m_valid(res_valid),
      .m_ready(out_pop),
      .m_data (res_data),
      .count  (res_count)
  );

  // ------------------------------------------------------------------------------------------
  // Output: a result with its waiting fields, else the report passing by.
  // ------------------------------------------------------------------------------------------
  assign m_rpt_valid = sel_res || (s_rpt_valid && !is_tok);
  assign {m_rpt_qid, m_rpt_ci, m_rpt_bytes, m_rpt_pkts, m_rpt_reason} = sel_res ? side_data :
      {s_rpt_qid, s_rpt_ci, s_rpt_bytes, s_rpt_pkts, s_rpt_reason};
  // The wake tick is driven only with a result; a report passing by carries zero, so its
  // fields hold while it waits even when a result reaches the result FIFO's head meanwhile.
  assign m_rpt_wake = sel_res ? res_data : {T_W{1'b0}};

  // The FIFOs' ready and the side FIFO's valid follow from the counts (omr_seg_wake_chk
  // asserts them).
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok;
  assign unused_ok = &{1'b0, side_ready, side_valid, res_ready, res_count};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
