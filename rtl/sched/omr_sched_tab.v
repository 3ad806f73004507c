// omr_sched_tab: per-queue tables of the scheduler and the operations on them.
// Function: a state RAM (per queue: active, parked, kick, enable, class, parked by an error,
//   parked on tokens, wake-up linked, wake tick, doorbell and progress kick during the
//   service; a progress kick serves only a queue parked on its window; the active bits
//   are the active-queue bitmap) and a producer-index RAM (per queue: SQ producer index,
//   burst), both single-port, NUM_QP + NUM_RAW entries, cleared by a sweep after reset. One
//   operation at a time by round-robin over doorbells, reports, kicks, error kicks, queue table
//   commands, wake-ups and invalidations (QP_CMD INVAL, taken only while inv_ok): read in a
//   phase-0 cycle, decide and write back in the next (phase-1) cycle. A no-tokens report parks
//   the queue and a wake-up not yet due links it again: both send a wake-up arm (arm_*, one
//   cycle after the decision) and are taken only while the arm FIFO has room (arm_room). The
//   decision may enqueue the queue in its class list (enq_*, one cycle later), charge its class
//   (chg_*), return a dispatch credit (rpt_done), or bypass an empty class list (byp_ok) straight
//   to the dispatch read (byp_*). Phase-1 cycles leave the producer-index RAM to dr_*.
// Latency: an operation completes two cycles after it is taken; one every two cycles.
// Handshakes: sources valid/ready (ready in the phase-0 cycle that takes them); dr_en only in
//   phase-1 cycles, data the next cycle; enq_valid and chg_valid are strobes (the class lists
//   always have room: a queue is in at most one list).
// Ordering: operations on one queue are serialised through this one pipeline, so a doorbell
//   and a report of the same queue see each other's writes in acceptance order.
`include "omr_defs.vh"
module omr_sched_tab #(
    parameter QID_W = 15,
    parameter NQ    = 16448
) (
    input  wire                   clk,          // clock
    input  wire                   rst,          // synchronous reset
    output wire                   phase,        // 0: operation read cycle, 1: write cycle
    output wire                   init_done,    // reset sweep finished
    // doorbells
    input  wire                   db_valid,     // doorbell valid
    output wire                   db_ready,     // taken
    input  wire [      QID_W-1:0] db_qid,       // queue
    input  wire [ `OMR_IDX_W-1:0] db_pi,        // new producer index
    // reports from the segmenter
    input  wire                   rpt_valid,    // report valid
    output wire                   rpt_ready,    // taken
    input  wire [      QID_W-1:0] rpt_qid,      // queue
    input  wire [ `OMR_IDX_W-1:0] rpt_ci,       // new consumer index
    input  wire [`OMR_MLEN_W-1:0] rpt_bytes,    // bytes sent
    input  wire [ `OMR_RPT_W-1:0] rpt_reason,   // reason
    input  wire [            7:0] rpt_pkts,     // packets sent
    input  wire [           15:0] rpt_wake,     // wake tick (reason no tokens)
    // rate-limiter wake-ups from the timer wheel, and arms to it
    input  wire                   wake_valid,   // wake-up valid
    output wire                   wake_ready,   // taken
    input  wire [      QID_W-1:0] wake_qid,     // queue
    input  wire [           15:0] wheel_now,    // the wheel's tick count
    input  wire                   arm_room,     // the arm FIFO takes one more arm
    output reg                    arm_valid,    // arm (strobe, the FIFO has room)
    output reg  [      QID_W-1:0] arm_qid,      // queue
    output reg  [           15:0] arm_dl,       // wake tick
    // kicks from requester retransmission and the error controller
    input  wire                   kick_valid,   // kick valid
    output wire                   kick_ready,   // taken
    input  wire [      QID_W-1:0] kick_qid,     // queue
    input  wire                   kick_rwd,     // 1: rewind (serve), 0: progress (window room)
    input  wire                   ekick_valid,  // error kick valid
    output wire                   ekick_ready,  // taken
    input  wire [      QID_W-1:0] ekick_qid,    // queue
    // queue table commands from the register block
    input  wire                   qt_valid,     // command valid
    output wire                   qt_ready,     // taken
    input  wire                   qt_we,        // write (else read)
    input  wire [      QID_W-1:0] qt_qid,       // queue
    input  wire                   qt_en,        // enable to write
    input  wire [            1:0] qt_cls,       // class to write
    input  wire [            7:0] qt_burst,     // burst to write
    output reg                    qt_done,      // command finished (pulse)
    output reg  [           31:0] qt_result,    // read result (Scheduler chapter)
    // queue invalidation (QP_CMD INVAL: the queue is created again)
    input  wire                   inv_valid,    // invalidation valid
    input  wire                   inv_ok,       // the doorbell FIFO is empty
    output wire                   inv_ready,    // taken
    input  wire [      QID_W-1:0] inv_qid,      // queue
    // dispatch read of producer index and burst (phase-1 cycles)
    input  wire                   dr_en,        // read enable
    input  wire [      QID_W-1:0] dr_qid,       // queue
    output wire [ `OMR_IDX_W-1:0] dr_pi,        // producer index, next cycle
    output wire [            7:0] dr_burst,     // burst, next cycle
    // class-list bypass (phase-1 cycles)
    input  wire [            3:0] byp_ok,       // per class: list empty, dispatch allowed now
    output wire                   byp_valid,    // dispatch this queue without the list
    output wire [            1:0] byp_cls,      // its class
    output wire [      QID_W-1:0] byp_qid,      // the queue
    // results
    output reg                    enq_valid,    // enqueue in a class list
    output reg  [            1:0] enq_cls,      // class
    output reg  [      QID_W-1:0] enq_qid,      // queue
    output reg                    chg_valid,    // charge a class
    output reg  [            1:0] chg_cls,      // class
    output reg  [`OMR_MLEN_W-1:0] chg_bytes,    // bytes
    output reg                    rpt_done,     // a report finished (credit back)
    // events
    output reg                    ev_db,        // doorbell that enqueued or updated
    output reg                    ev_coal,      // doorbell of an active queue (coalesced)
    output reg  [            4:0] ev_rpt,       // report by reason (OMR_RPT_*)
    output reg                    ev_kick,      // kick taken
    output reg                    ev_ekick,     // error kick taken
    output reg                    ev_park,      // queue parked (window or error)
    output reg                    ev_notok,     // no-tokens report with no packet sent
    output reg                    ev_wake,      // wake-up made a queue ready
    output reg                    ev_tpark      // queue parked on tokens
);

  localparam QA_W = $clog2(NQ);
  localparam ST_W = 27;
  localparam S_ACT = 0;
  localparam S_PARK = 1;
  localparam S_KICK = 2;
  localparam S_EN = 3;
  localparam S_CLS = 4;
  localparam S_PERR = 6;
  localparam S_TOK = 7;  // parked on tokens, waiting for its wake-up
  localparam S_WQ = 8;  // wake-up entry linked in the wheel
  localparam S_TICK = 9;  // wake tick (16 bits)
  localparam S_DBS = 25;  // a doorbell landed while the queue was queued or in service
  localparam S_PKICK = 26;  // a progress kick landed while the queue was queued or in service
  localparam TICK_W = 16;
  localparam PI_W = 24;
  localparam NSRC = 7;
  localparam SRC_DB = 0;
  localparam SRC_RPT = 1;
  localparam SRC_KICK = 2;
  localparam SRC_EKICK = 3;
  localparam SRC_QT = 4;
  localparam SRC_WAKE = 5;
  localparam SRC_INV = 6;

  generate
    if (NQ < 2 || QA_W > QID_W) begin : g_bad_nq
      $error("omr_sched_tab: NQ must be 2 to 2^QID_W");
    end
  endgenerate

  // ------------------------------------------------------------------------------------------
  // Phase and reset sweep.
  // ------------------------------------------------------------------------------------------
  reg            phase_reg;
  reg            init_reg;
  reg [QA_W-1:0] init_q_reg;

  always @(posedge clk) begin
    if (rst) begin
      phase_reg <= 1'b0;
    end else begin
      phase_reg <= !phase_reg;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      init_reg   <= 1'b1;
      init_q_reg <= {QA_W{1'b0}};
    end else if (init_reg) begin
      init_q_reg <= init_q_reg + 1'b1;
      if (init_q_reg == NQ[QA_W-1:0] - 1'b1) begin
        init_reg <= 1'b0;
      end
    end
  end

  assign phase     = phase_reg;
  assign init_done = !init_reg;

  // ------------------------------------------------------------------------------------------
  // P0 (phase 0): pick a source, read the state, access the producer-index RAM.
  // ------------------------------------------------------------------------------------------
  wire [ NSRC-1:0] src_req;
  wire [ NSRC-1:0] src_gnt;
  wire [      2:0] src_idx;
  wire             p0_go;
  reg  [QID_W-1:0] p0_qid;

  wire             rpt_arms;

  // A no-tokens report and a wake-up may send an arm: taken only while the arm FIFO has room.
  assign rpt_arms = (rpt_reason == `OMR_RPT_TOKENS);
  // An invalidation waits until no doorbell is in the doorbell FIFO (inv_ok), so no older
  // doorbell writes its producer index after it.
  assign src_req = {
    inv_valid && inv_ok,
    wake_valid && arm_room,
    qt_valid,
    ekick_valid,
    kick_valid,
    rpt_valid && (!rpt_arms || arm_room),
    db_valid
  };
  assign p0_go = !init_reg && !phase_reg && (src_req != {NSRC{1'b0}});

  omr_rr_arb #(
      .N(NSRC)
  ) u_src_arb (
      .clk      (clk),
      .rst      (rst),
      .req      (src_req),
      .grant    (src_gnt),
      .grant_idx(src_idx),
      .accept   (p0_go)
  );

  assign db_ready    = p0_go && src_gnt[SRC_DB];
  assign rpt_ready   = p0_go && src_gnt[SRC_RPT];
  assign kick_ready  = p0_go && src_gnt[SRC_KICK];
  assign ekick_ready = p0_go && src_gnt[SRC_EKICK];
  assign qt_ready    = p0_go && src_gnt[SRC_QT];
  assign wake_ready  = p0_go && src_gnt[SRC_WAKE];
  assign inv_ready   = p0_go && src_gnt[SRC_INV];

  always @* begin
    case (src_idx)
      SRC_DB[2:0]:    p0_qid = db_qid;
      SRC_RPT[2:0]:   p0_qid = rpt_qid;
      SRC_KICK[2:0]:  p0_qid = kick_qid;
      SRC_EKICK[2:0]: p0_qid = ekick_qid;
      SRC_WAKE[2:0]:  p0_qid = wake_qid;
      SRC_INV[2:0]:   p0_qid = inv_qid;
      default:        p0_qid = qt_qid;
    endcase
  end

  // Operation registers for P1.
  reg                   p1_v_reg;
  reg [            2:0] p1_src;
  reg [      QID_W-1:0] p1_qid;
  reg [ `OMR_IDX_W-1:0] p1_ci;
  reg [`OMR_MLEN_W-1:0] p1_bytes;
  reg [ `OMR_RPT_W-1:0] p1_reason;
  reg [            7:0] p1_pkts;
  reg [     TICK_W-1:0] p1_wake;
  reg                   p1_krwd;
  reg                   p1_qt_we;
  reg                   p1_qt_en;
  reg [            1:0] p1_qt_cls;

  always @(posedge clk) begin
    if (rst) begin
      p1_v_reg <= 1'b0;
    end else begin
      p1_v_reg <= p0_go;
    end
  end

  always @(posedge clk) begin
    if (p0_go) begin
      p1_src    <= src_idx;
      p1_qid    <= p0_qid;
      p1_ci     <= rpt_ci;
      p1_bytes  <= rpt_bytes;
      p1_reason <= rpt_reason;
      p1_pkts   <= rpt_pkts;
      p1_wake   <= rpt_wake;
      p1_krwd   <= kick_rwd;
      p1_qt_we  <= qt_we;
      p1_qt_en  <= qt_en;
      p1_qt_cls <= qt_cls;
    end
  end

  // ------------------------------------------------------------------------------------------
  // RAMs. Producer-index RAM lanes: [15:0] producer index (two lanes), [23:16] burst.
  // ------------------------------------------------------------------------------------------
  wire [ST_W-1:0] st_rd;
  reg  [ST_W-1:0] st_wr;
  wire [PI_W-1:0] pi_rd;
  wire            pi_en;
  wire            pi_we;
  wire [     2:0] pi_mask;
  wire [QA_W-1:0] pi_addr;
  wire [PI_W-1:0] pi_wdata;
  wire            db_wr;
  wire            qt_wr;
  wire            inv_wr;

  // A doorbell writes the producer index, an invalidation clears it, a table write writes
  // the burst lane only (a running queue keeps its producer index).
  assign db_wr    = p0_go && src_gnt[SRC_DB];
  assign qt_wr    = p0_go && src_gnt[SRC_QT] && qt_we;
  assign inv_wr   = p0_go && src_gnt[SRC_INV];
  assign pi_en    = init_reg || p0_go || (phase_reg && dr_en);
  assign pi_we    = init_reg || db_wr || qt_wr || inv_wr;
  assign pi_mask  = init_reg ? 3'b111 : (db_wr || inv_wr) ? 3'b011 : 3'b100;
  assign pi_addr  = init_reg ? init_q_reg : phase_reg ? dr_qid[QA_W-1:0] : p0_qid[QA_W-1:0];
  assign pi_wdata = (init_reg || inv_wr) ? {PI_W{1'b0}} : {qt_burst, db_pi};

  omr_ram_1rw #(
      .WIDTH(PI_W),
      .DEPTH(NQ),
      .LANES(3)
  ) u_pi_ram (
      .clk  (clk),
      .en   (pi_en),
      .we   (pi_we),
      .wmask(pi_mask),
      .addr (pi_addr),
      .wdata(pi_wdata),
      .rdata(pi_rd)
  );

  assign dr_pi    = pi_rd[15:0];
  assign dr_burst = pi_rd[23:16];

  omr_ram_1rw #(
      .WIDTH(ST_W),
      .DEPTH(NQ),
      .LANES(1)
  ) u_st_ram (
      .clk  (clk),
      .en   (init_reg || p0_go || p1_v_reg),
      .we   (init_reg || p1_v_reg),
      .wmask(1'b1),
      .addr (init_reg ? init_q_reg : p1_v_reg ? p1_qid[QA_W-1:0] : p0_qid[QA_W-1:0]),
      .wdata(init_reg ? {ST_W{1'b0}} : st_wr),
      .rdata(st_rd)
  );

  // ------------------------------------------------------------------------------------------
  // P1 (phase 1): decision and write-back.
  // ------------------------------------------------------------------------------------------
  wire              s_act;
  wire              s_park;
  wire              s_kick;
  wire              s_perr;
  wire              s_tok;
  wire              s_wq;
  wire              s_dbs;
  wire              s_pkick;
  wire              s_en;
  wire [       1:0] s_cls;
  wire [TICK_W-1:0] s_tick;
  wire              is_db;
  wire              is_rpt;
  wire              is_kick;
  wire              is_ekick;
  wire              is_pkick;
  wire              is_skick;
  wire              is_qt;
  wire              is_wake;
  wire              is_inv;
  wire              work;
  wire              hold;
  wire              rescue;
  wire              err_again;
  wire              no_tok;
  wire [TICK_W-1:0] wait_d;
  wire              due;
  reg               enq;
  reg               arm;

  assign s_act     = st_rd[S_ACT];
  assign s_park    = st_rd[S_PARK];
  assign s_kick    = st_rd[S_KICK];
  assign s_perr    = st_rd[S_PERR];
  assign s_tok     = st_rd[S_TOK];
  assign s_wq      = st_rd[S_WQ];
  assign s_dbs     = st_rd[S_DBS];
  assign s_pkick   = st_rd[S_PKICK];
  assign s_en      = st_rd[S_EN];
  assign s_cls     = st_rd[S_CLS+:2];
  assign s_tick    = st_rd[S_TICK+:TICK_W];
  assign is_db     = p1_v_reg && (p1_src == SRC_DB[2:0]);
  assign is_rpt    = p1_v_reg && (p1_src == SRC_RPT[2:0]);
  assign is_kick   = p1_v_reg && (p1_src == SRC_KICK[2:0]);
  assign is_ekick  = p1_v_reg && (p1_src == SRC_EKICK[2:0]);
  // Kick kinds: a progress kick of requester retransmission (window room) and the kicks that
  // ask for a service (a rewind of requester retransmission, the error controller's kick).
  assign is_pkick  = is_kick && !p1_krwd;
  assign is_skick  = (is_kick && p1_krwd) || is_ekick;
  assign is_qt     = p1_v_reg && (p1_src == SRC_QT[2:0]);
  assign is_wake   = p1_v_reg && (p1_src == SRC_WAKE[2:0]);
  assign is_inv    = p1_v_reg && (p1_src == SRC_INV[2:0]);
  // The scheduler owns the producer index: work remains when the reported consumer index
  // differs from it, whatever the reason (a doorbell during the service is never lost).
  assign work      = (p1_ci != pi_rd[15:0]);
  // Window full and error park the queue until a kick (one that came during the service
  // counts).
  assign hold      = (p1_reason == `OMR_RPT_WINDOW) || (p1_reason == `OMR_RPT_ERROR);
  // A kick during the service keeps a window-full or error report from parking the queue; a
  // progress kick only a window-full one (progress adds room, never work or a retry).
  assign rescue    = s_kick || (s_pkick && (p1_reason == `OMR_RPT_WINDOW));
  // A doorbell that landed while the queue was queued or in service serves it once more
  // after an error report, as it would have served the queue parked by that report.
  assign err_again = (p1_reason == `OMR_RPT_ERROR) && s_dbs;
  assign no_tok    = (p1_reason == `OMR_RPT_TOKENS);
  // A wake-up is due when the wheel's tick count has reached the stored wake tick (16-bit
  // serial compare: a wait is below 2^13 ticks). The wheel fires a tick more than
  // TIMER_SLOTS - 1 ahead early; that wake-up is not due and the queue is linked again.
  assign wait_d    = s_tick - wheel_now;
  assign due       = (wait_d == {TICK_W{1'b0}}) || wait_d[TICK_W-1];

  always @* begin
    st_wr = st_rd;
    enq   = 1'b0;
    arm   = 1'b0;
    if (is_db) begin
      // A queue parked by an error report is served again by its next doorbell: a flush
      // walk that ended at a control block with an AXI error reads it again, and the WQEs
      // posted since are flushed. One service per doorbell, so a persistent error does not
      // make the queue spin. A queue parked on a full window waits for its kick; one parked
      // on tokens for its wake-up (the doorbell's producer index is recorded either way).
      if (s_en && (!s_act || (s_park && s_perr))) begin
        st_wr[S_ACT]  = 1'b1;
        st_wr[S_PARK] = 1'b0;
        enq           = 1'b1;
      end else if (s_act && !s_park) begin
        st_wr[S_DBS] = 1'b1;
      end
    end
    if (is_rpt) begin
      st_wr[S_KICK]  = 1'b0;
      st_wr[S_PKICK] = 1'b0;
      st_wr[S_DBS]   = 1'b0;
      if (!s_en) begin
        st_wr[S_ACT]  = 1'b0;
        st_wr[S_PARK] = 1'b0;
      end else if (no_tok) begin
        // Parked until the bucket holds the stopped packet's tokens. An entry still linked
        // from an earlier park (ended by an error kick or a table write) is not linked again:
        // its wake-up finds the new tick and wakes the queue or links it for that tick.
        st_wr[S_PARK]         = 1'b1;
        st_wr[S_TOK]          = 1'b1;
        st_wr[S_TICK+:TICK_W] = p1_wake;
        st_wr[S_WQ]           = 1'b1;
        arm                   = !s_wq;
      end else if (hold && !rescue && !err_again) begin
        st_wr[S_PARK] = 1'b1;
        st_wr[S_PERR] = (p1_reason == `OMR_RPT_ERROR);
      end else if (hold || work || s_kick) begin
        st_wr[S_PARK] = 1'b0;
        enq           = 1'b1;
      end else begin
        st_wr[S_ACT]  = 1'b0;
        st_wr[S_PARK] = 1'b0;
      end
    end
    if (is_skick) begin
      // A kick leaves a queue parked on tokens parked (its bucket is still empty; the service
      // at its wake-up reads the newer context); an error kick serves it (the flush needs no
      // tokens) and its linked entry is ignored when it fires.
      if (s_en && (!s_act || (s_park && (!s_tok || is_ekick)))) begin
        st_wr[S_ACT]  = 1'b1;
        st_wr[S_PARK] = 1'b0;
        enq           = 1'b1;
      end else if (s_act && !(s_park && s_tok)) begin
        st_wr[S_KICK] = 1'b1;
      end
    end
    if (is_pkick) begin
      // Progress (UNA_PSN, CPL_IDX, RD_RET moved on) opens room only for a queue parked on its
      // window, a fence or the outstanding-Read limit (all report a full window), and for a
      // service that may still stop on the older state (its progress kick bit). An idle queue
      // has no work; a queue parked on tokens waits for its wake-up, one parked by an error
      // for its doorbell or the error controller's kick: the kick is dropped.
      if (s_en && s_act && s_park && !s_tok && !s_perr) begin
        st_wr[S_PARK] = 1'b0;
        enq           = 1'b1;
      end else if (s_act && !s_park) begin
        st_wr[S_PKICK] = 1'b1;
      end
    end
    if (is_qt && p1_qt_we) begin
      st_wr[S_EN]     = p1_qt_en;
      st_wr[S_CLS+:2] = p1_qt_cls;
      // Enabling an idle or parked queue makes it eligible (a queue disabled while it was
      // parked or had work recorded); its service reports no work if there is none.
      if (p1_qt_en && (!s_act || s_park)) begin
        st_wr[S_ACT]  = 1'b1;
        st_wr[S_PARK] = 1'b0;
        enq           = 1'b1;
      end
    end
    if (is_wake) begin
      // The wheel has unlinked the entry. A queue still parked on tokens wakes when the tick
      // is due (or goes idle if disabled meanwhile) and is linked again when it is not.
      st_wr[S_WQ] = 1'b0;
      if (s_park && s_tok) begin
        if (!s_en) begin
          st_wr[S_ACT]  = 1'b0;
          st_wr[S_PARK] = 1'b0;
        end else if (due) begin
          st_wr[S_PARK] = 1'b0;
          enq           = 1'b1;
        end else begin
          st_wr[S_WQ] = 1'b1;
          arm         = 1'b1;
        end
      end
    end
    if (is_inv) begin
      // The queue is created again: the producer index was cleared in phase 0; the park, its
      // marks, the kick and the doorbell mark belong to the older queue. A queue that is
      // queued or in service stays active (it is in a class list or a segmenter slot) with
      // its kick set, so the report of that service serves the new queue again on its own
      // context (or parks it on tokens, to be woken). A linked wake-up entry stays linked (the
      // wheel owns it); its wake-up finds the queue not parked on tokens and does nothing.
      st_wr[S_KICK]  = s_act && !s_park;
      st_wr[S_PKICK] = 1'b0;
      st_wr[S_DBS]   = 1'b0;
      st_wr[S_PARK]  = 1'b0;
      if (!s_act || s_park) begin
        st_wr[S_ACT] = 1'b0;
      end
    end
    // The error mark and the token park live only while the queue is parked.
    if (!st_wr[S_PARK]) begin
      st_wr[S_PERR] = 1'b0;
      st_wr[S_TOK]  = 1'b0;
    end
  end

  // Wake-up arms, one cycle after the decision; the FIFO had room when the operation was
  // taken (arm_room counts this arm as well).
  always @(posedge clk) begin
    if (rst) begin
      arm_valid <= 1'b0;
    end else begin
      arm_valid <= arm;
    end
  end

  always @(posedge clk) begin
    if (arm) begin
      arm_qid <= p1_qid;
      arm_dl  <= st_wr[S_TICK+:TICK_W];
    end
  end

  // A queue whose class list is empty skips the list (the idle-class bypass of the dispatch
  // latency budget); the dispatch side then reads its producer index in this phase-1 cycle,
  // after the doorbell's write of the previous cycle.
  assign byp_valid = enq && byp_ok[st_wr[S_CLS+:2]];
  assign byp_cls   = st_wr[S_CLS+:2];
  assign byp_qid   = p1_qid;

  // Results, one cycle after the decision.
  always @(posedge clk) begin
    if (rst) begin
      enq_valid <= 1'b0;
      chg_valid <= 1'b0;
      rpt_done  <= 1'b0;
      qt_done   <= 1'b0;
    end else begin
      enq_valid <= enq && !byp_valid;
      chg_valid <= is_rpt;
      rpt_done  <= is_rpt;
      qt_done   <= is_qt;
    end
  end

  always @(posedge clk) begin
    if (enq) begin
      enq_cls <= st_wr[S_CLS+:2];
      enq_qid <= p1_qid;
    end
  end

  always @(posedge clk) begin
    if (is_rpt) begin
      chg_cls   <= s_cls;
      chg_bytes <= p1_bytes;
    end
  end

  always @(posedge clk) begin
    if (is_qt) begin
      qt_result <= {s_wq, s_tok, s_kick, s_park, s_act, s_en, s_cls, pi_rd[23:16], pi_rd[15:0]};
    end
  end

  // Events.
  always @(posedge clk) begin
    if (rst) begin
      ev_db    <= 1'b0;
      ev_coal  <= 1'b0;
      ev_rpt   <= 5'd0;
      ev_kick  <= 1'b0;
      ev_ekick <= 1'b0;
      ev_park  <= 1'b0;
      ev_notok <= 1'b0;
      ev_wake  <= 1'b0;
      ev_tpark <= 1'b0;
    end else begin
      ev_db    <= is_db;
      ev_coal  <= is_db && s_act;
      ev_rpt   <= is_rpt ? (5'd1 << p1_reason) : 5'd0;
      ev_kick  <= p1_v_reg && (p1_src == SRC_KICK[2:0]);
      ev_ekick <= p1_v_reg && (p1_src == SRC_EKICK[2:0]);
      ev_park  <= is_rpt && s_en && !no_tok && hold && !rescue && !err_again;
      // A dispatch that found no tokens: its service sent nothing (a retry).
      ev_notok <= is_rpt && no_tok && (p1_pkts == 8'd0);
      ev_wake  <= is_wake && s_park && s_tok && s_en && due;
      ev_tpark <= is_rpt && s_en && no_tok;
    end
  end

endmodule
