// omr_sched_drr: class queues, deficit round-robin and dispatch of the scheduler.
// Function: four class queues (omr_dmq, NUM_Q = 4, one slot per queue index), a queue count
//   per class, deficit round-robin across the classes (a class keeps the turn while it has
//   queues and a positive deficit; a class taking the turn gains its quantum; reports charge
//   their bytes) and round-robin within a class (FIFO order of the class queue). A dispatch
//   dequeues the head of the class in turn, reads its producer index and burst, and is pushed
//   to the dispatch FIFO; at most OMR_SCHED_AHEAD dispatches are outstanding (credit returned
//   by each report). Freeze stops dispatch; a step allows one dispatch while frozen.
// Latency: dequeue (phase 1) to dispatch FIFO push three cycles (class queue two, producer
//   index read one); one dispatch every two cycles. A queue of a class whose list is empty
//   bypasses the list (byp_*, from the table's decision): producer-index read in that phase-1
//   cycle, FIFO push the next cycle. An empty dispatch FIFO is passed by: the dispatch is
//   offered on m_dsp in the cycle it would be pushed.
// Handshakes: m_dsp valid/ready from the dispatch FIFO; enq/chg/rpt_done strobes from the
//   table pipeline; the producer-index read (dr_*) in phase-1 cycles only.
// Timing: a deficit is charged in phase-0 cycles (the table's charge strobe) and gains its
//   quantum in phase-1 cycles, so each deficit register sees one add per cycle.
`include "omr_defs.vh"
module omr_sched_drr #(
    parameter QID_W = 15,
    parameter NQ    = 16448
) (
    input  wire                   clk,          // clock
    input  wire                   rst,          // synchronous reset
    input  wire                   phase,        // table phase
    input  wire                   tab_ready,    // table sweep done
    output wire                   init_done,    // class queues ready
    // from the table pipeline
    input  wire                   enq_valid,    // enqueue a queue
    input  wire [            1:0] enq_cls,      // its class
    input  wire [      QID_W-1:0] enq_qid,      // the queue
    input  wire                   chg_valid,    // charge a class
    input  wire [            1:0] chg_cls,      // class
    input  wire [`OMR_MLEN_W-1:0] chg_bytes,    // bytes
    input  wire                   rpt_done,     // a dispatch credit returns
    // class-list bypass
    output wire [            3:0] byp_ok,       // per class: an enqueue may bypass the list
    input  wire                   byp_valid,    // a queue bypasses its class list
    input  wire [            1:0] byp_cls,      // its class
    input  wire [      QID_W-1:0] byp_qid,      // the queue
    // producer-index read
    output wire                   dr_en,        // read enable (phase 1)
    output wire [      QID_W-1:0] dr_qid,       // queue
    input  wire [ `OMR_IDX_W-1:0] dr_pi,        // producer index (next cycle)
    input  wire [            7:0] dr_burst,     // burst (next cycle)
    // control
    input  wire                   enable,       // global enable: dispatch only while set
    input  wire                   freeze,       // stop dispatch
    input  wire                   step,         // one dispatch while frozen (pulse)
    output wire                   step_pend,    // a step is waiting
    input  wire [       4*24-1:0] quantum,      // bytes per turn, class i at [24*i +: 24]
    // dispatches to the segmenter
    output wire                   m_dsp_valid,  // dispatch valid
    input  wire                   m_dsp_ready,  // taken
    output wire [      QID_W-1:0] m_dsp_qid,    // queue
    output wire [ `OMR_IDX_W-1:0] m_dsp_pi,     // producer index
    output wire [            7:0] m_dsp_burst,  // burst
    output wire [            1:0] m_dsp_cls,    // class
    // status and events
    output wire [       4*28-1:0] deficit,      // deficits, class i at [28*i +: 28] (signed)
    output wire [            7:0] ahead,        // dispatches outstanding
    output reg  [      QID_W+1:0] last_dsp,     // {class, queue} of the last dispatch
    output reg  [           31:0] dsp_count,    // dispatches (wrapping)
    output reg  [            3:0] ev_dsp        // dispatch per class
);

  localparam NCLS = 4;
  localparam DEF_W = 28;
  localparam Q_W = 24;
  localparam CNT_W = $clog2(NQ + 1);
  localparam AHEAD = `OMR_SCHED_AHEAD;
  localparam OUT_DEPTH = 4;
  localparam DSP_W = QID_W + `OMR_IDX_W + 8 + 2;
  localparam [Q_W-1:0] CHG_MAX = {Q_W{1'b1}};

  generate
    if (NQ < 4) begin : g_bad_nq
      $error("omr_sched_drr: NQ must be at least 4");
    end
    if (AHEAD < 1 || AHEAD > 255) begin : g_bad_ahead
      $error("omr_sched_drr: OMR_SCHED_AHEAD must be 1 to 255");
    end
  endgenerate

  // ------------------------------------------------------------------------------------------
  // Class queues.
  // ------------------------------------------------------------------------------------------
  wire                    q_init;
  wire                    enq_ready;
  wire                    deq_valid;
  wire                    deq_ready;
  reg  [             1:0] deq_cls;
  wire                    rsp_valid;
  wire                    rsp_empty;
  wire [             1:0] rsp_cls;
  wire [       QID_W-1:0] rsp_qid;
  wire                    peek_ready;
  wire                    peek_valid;
  wire                    peek_empty;
  wire [             1:0] peek_cls;
  wire [       QID_W-1:0] peek_data;
  wire [$clog2(NQ+1)-1:0] free_count;

  // The table pipeline guarantees a free slot (a queue is in at most one class queue); the
  // response's empty flag never rises (a class is dequeued only while its count is above zero).
  // Peek is not used.
  omr_dmq #(
      .NUM_Q(NCLS),
      .DEPTH(NQ),
      .WIDTH(QID_W)
  ) u_cls_q (
      .clk         (clk),
      .rst         (rst),
      .s_enq_valid (enq_valid),
      .s_enq_ready (enq_ready),
      .s_enq_qid   (enq_cls),
      .s_enq_data  (enq_qid),
      .s_deq_valid (deq_valid),
      .s_deq_ready (deq_ready),
      .s_deq_qid   (deq_cls),
      .m_deq_valid (rsp_valid),
      .m_deq_empty (rsp_empty),
      .m_deq_qid   (rsp_cls),
      .m_deq_data  (rsp_qid),
      .s_peek_valid(1'b0),
      .s_peek_ready(peek_ready),
      .s_peek_qid  (2'd0),
      .m_peek_valid(peek_valid),
      .m_peek_empty(peek_empty),
      .m_peek_qid  (peek_cls),
      .m_peek_data (peek_data),
      .free_count  (free_count),
      .init_done   (q_init)
  );

  assign init_done = q_init;

  // ------------------------------------------------------------------------------------------
  // Queue counts per class and dispatch credits.
  // ------------------------------------------------------------------------------------------
  reg  [CNT_W-1:0] cnt_reg   [0:NCLS-1];
  reg  [      7:0] ahead_reg;
  reg  [      1:0] fly_reg;
  wire             deq_go;
  wire             dsp_go;
  wire [      2:0] out_count;
  wire             out_room;

  assign out_room = ({1'b0, out_count} + {2'b00, fly_reg} < OUT_DEPTH[3:0]);

  genvar gc;
  generate
    for (gc = 0; gc < NCLS; gc = gc + 1) begin : g_cnt
      localparam [1:0] CLS = gc;
      wire inc;
      wire dec;
      assign inc = enq_valid && (enq_cls == CLS);
      assign dec = deq_go && (deq_cls == CLS);
      always @(posedge clk) begin
        if (rst) begin
          cnt_reg[gc] <= {CNT_W{1'b0}};
        end else if (inc && !dec) begin
          cnt_reg[gc] <= cnt_reg[gc] + 1'b1;
        end else if (dec && !inc) begin
          cnt_reg[gc] <= cnt_reg[gc] - 1'b1;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      ahead_reg <= 8'd0;
    end else if (dsp_go && !rpt_done) begin
      ahead_reg <= ahead_reg + 8'd1;
    end else if (rpt_done && !dsp_go) begin
      ahead_reg <= ahead_reg - 8'd1;
    end
  end

  assign ahead = ahead_reg;

  // ------------------------------------------------------------------------------------------
  // Deficit round-robin (phase 1: dispatch from the class in turn, or pass the turn on).
  // ------------------------------------------------------------------------------------------
  reg signed [DEF_W-1:0] def_reg  [0:NCLS-1];
  reg        [      1:0] cur_reg;
  reg                    step_reg;
  wire       [      1:0] nxt;
  wire                   cur_has;
  wire                   cur_pos;
  wire                   may;
  wire                   pass;
  wire       [  Q_W-1:0] q_nxt;
  wire       [  Q_W-1:0] chg_amt;

  assign nxt = cur_reg + 2'd1;
  assign cur_has = (cnt_reg[cur_reg] != {CNT_W{1'b0}});
  assign cur_pos = (def_reg[cur_reg] > 0);
  assign may = q_init && tab_ready && enable && (!freeze || step_reg) &&
      (ahead_reg < AHEAD[7:0]) && out_room;
  assign deq_go = phase && may && cur_has && cur_pos && deq_ready;
  assign pass = phase && !(cur_has && cur_pos);
  assign q_nxt   = (quantum[Q_W*nxt+:Q_W] == {Q_W{1'b0}}) ? {{(Q_W - 1) {1'b0}}, 1'b1} :
      quantum[Q_W*nxt+:Q_W];
  assign chg_amt = (chg_bytes > {8'd0, CHG_MAX}) ? CHG_MAX : chg_bytes[Q_W-1:0];

  assign deq_valid = phase && may && cur_has && cur_pos;
  // A dispatch is a list dequeue or a bypass; never both in one cycle (the bypass waits for a
  // cycle without dequeue and without a list response, which use the same read stage).
  assign dsp_go = deq_go || byp_valid;

  // Bypass: the class list is empty (no entry and no enqueue landing), the class may take a
  // turn (positive deficit), dispatch is allowed, and the read stage is free this cycle.
  genvar gb;
  generate
    for (gb = 0; gb < NCLS; gb = gb + 1) begin : g_byp
      localparam [1:0] CLS = gb;
      assign byp_ok[gb] = phase && may && !deq_valid && !rsp_valid &&
          (cnt_reg[gb] == {CNT_W{1'b0}}) && !(enq_valid && enq_cls == CLS) && (def_reg[gb] > 0);
    end
  endgenerate

  always @* begin
    deq_cls = cur_reg;
  end

  always @(posedge clk) begin
    if (rst) begin
      cur_reg <= 2'd0;
    end else if (pass) begin
      cur_reg <= nxt;
    end
  end

  // Deficits: charged by reports (phase 0), topped up when a class takes the turn (phase 1).
  // A class whose queues are all in service (or that has none) passes the turn and keeps at
  // most one quantum, so a class with few queues does not lose its share while they are out.
  generate
    for (gc = 0; gc < NCLS; gc = gc + 1) begin : g_def
      localparam [1:0] CLS = gc;
      reg signed [DEF_W:0] charged;
      reg signed [DEF_W:0] floor;
      // A class owes at most four quanta: a service far larger than the quantum (a long burst)
      // cannot stall its class for many rounds, and the round-robin stays work-conserving.
      always @* begin
        charged = {def_reg[gc][DEF_W-1], def_reg[gc]} - $signed({5'b00000, chg_amt});
        floor   = -$signed({3'b000, quantum[Q_W*gc+:Q_W], 2'b00});
      end
      always @(posedge clk) begin
        if (rst) begin
          def_reg[gc] <= {DEF_W{1'b0}};
        end else if (chg_valid && chg_cls == CLS) begin
          def_reg[gc] <= (charged < floor) ? floor[DEF_W-1:0] : charged[DEF_W-1:0];
        end else if (pass && nxt == CLS) begin
          if (cnt_reg[gc] == {CNT_W{1'b0}}) begin
            def_reg[gc] <= (def_reg[gc] > $signed({4'b0000, q_nxt})) ? $signed({4'b0000, q_nxt}) :
                def_reg[gc];
          end else begin
            def_reg[gc] <= def_reg[gc] + $signed({4'b0000, q_nxt});
          end
        end
      end
      assign deficit[DEF_W*gc+:DEF_W] = def_reg[gc];
    end
  endgenerate

  // Single step.
  always @(posedge clk) begin
    if (rst) begin
      step_reg <= 1'b0;
    end else if (step) begin
      step_reg <= 1'b1;
    end else if (dsp_go && freeze) begin
      step_reg <= 1'b0;
    end
  end

  assign step_pend = step_reg;

  // ------------------------------------------------------------------------------------------
  // Dispatch: class queue response (two cycles, phase 1 again), producer-index read, FIFO.
  // ------------------------------------------------------------------------------------------
  reg              rd_v_reg;
  reg  [QID_W-1:0] rd_qid_reg;
  reg  [      1:0] rd_cls_reg;
  wire [DSP_W-1:0] out_word;
  wire [DSP_W-1:0] out_data;
  wire             out_ready;

  assign dr_en  = rsp_valid || byp_valid;
  assign dr_qid = byp_valid ? byp_qid : rsp_qid;

  always @(posedge clk) begin
    if (rst) begin
      rd_v_reg <= 1'b0;
    end else begin
      rd_v_reg <= rsp_valid || byp_valid;
    end
  end

  always @(posedge clk) begin
    if (rsp_valid || byp_valid) begin
      rd_qid_reg <= byp_valid ? byp_qid : rsp_qid;
      rd_cls_reg <= byp_valid ? byp_cls : rsp_cls;
    end
  end

  // Dispatches between the dequeue and the FIFO push (at most two: one every two cycles).
  always @(posedge clk) begin
    if (rst) begin
      fly_reg <= 2'd0;
    end else if (dsp_go && !rd_v_reg) begin
      fly_reg <= fly_reg + 2'd1;
    end else if (rd_v_reg && !dsp_go) begin
      fly_reg <= fly_reg - 2'd1;
    end
  end

  assign out_word = {rd_qid_reg, dr_pi, dr_burst, rd_cls_reg};

  // The dispatch FIFO is passed by when it is empty: the dispatch read in this cycle is offered
  // at once and pushed only if the segmenter does not take it, so the order stays the FIFO's.
  wire out_valid;
  wire out_pass;
  wire out_push;

  assign out_pass = rd_v_reg && (out_count == 3'd0);
  assign out_push = rd_v_reg && !(out_pass && m_dsp_ready);

  omr_sync_fifo #(
      .WIDTH(DSP_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk    (clk),
      .rst    (rst),
      .s_valid(out_push),
      .s_ready(out_ready),
      .s_data (out_word),
      .m_valid(out_valid),
      .m_ready(m_dsp_ready),
      .m_data (out_data),
      .count  (out_count)
  );

  assign m_dsp_valid                                   = out_valid || out_pass;
  assign {m_dsp_qid, m_dsp_pi, m_dsp_burst, m_dsp_cls} = out_valid ? out_data : out_word;

  always @(posedge clk) begin
    if (rst) begin
      last_dsp  <= {(QID_W + 2) {1'b0}};
      dsp_count <= 32'd0;
    end else if (rd_v_reg) begin
      last_dsp  <= {rd_cls_reg, rd_qid_reg};
      dsp_count <= dsp_count + 32'd1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      ev_dsp <= 4'd0;
    end else begin
      ev_dsp <= deq_go ? (4'd1 << cur_reg) : byp_valid ? (4'd1 << byp_cls) : 4'd0;
    end
  end

  // Status of the class queue cell and the FIFO's registered ready are covered by the counts
  // above (room is checked before a dequeue); the peek port is tied off.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok;
  assign unused_ok = &{1'b0, enq_ready, rsp_empty, peek_ready, peek_valid, peek_empty,
                       peek_cls, peek_data, free_count, out_ready};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
