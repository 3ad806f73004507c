// omr_resp_rdt: responder read-request table on per-queue lists.
// Function: ENTRIES entries, each one Read request of one queue; each queue's entries are a
//   list in arrival order (head the oldest) in RAM: a queue table (head, tail, entries, live
//   entries, jobs outstanding, deferred-refusal flag; NUM_QP rows), a link RAM and a PSN RAM
//   (first PSN, PSN count); VA, rkey, length, PD, MTU, MSN and ACK fields in a RAM the
//   generator reads. A new Read appends a free entry, or recycles the queue's oldest (moved to
//   the tail) once it has no job or, at the queue's depth, once its original response is
//   issued (its replays are abandoned: m_job_stale, m_abn), or is refused; a duplicate walks
//   its queue's list and replays the newest live entry holding its PSN, is dropped before the
//   oldest live entry (a Read its requester has completed), or is refused; a done report
//   releases the entry's job and starts the queue's next; an RQ flush marks the queue's entries
//   stale. A refusal sends its error report; its NAK goes with it for a queue with no entry,
//   else a deferred-refusal job in the queue's order (one per queue). A tail NAK (s_tn): sent
//   now, a deferred job taken back at the run FIFO head (m_tnj), or dropped. Jobs go to the run
//   FIFO, or behind the queue's earlier jobs in an omr_dmq.
// Latency: one operation per cycle through I (queue-table read), D (decide; entry RAMs, flops,
//   jobs, refusals) and C (queue-table write); D forwards the rows of C and the last write. A
//   duplicate holds D one cycle per entry of its queue plus one. A job reaches the run FIFO at
//   D, or two cycles after the D of the done report that dequeues it.
// Handshakes: s_rq, s_dn, s_tn, m_nak (skid buffer), m_job, s_rot valid/ready; m_tnd, m_tnj,
//   m_abn pulses; the RAM read port has no handshake. Done reports first, then s_tn, then s_rq.
`include "omr_defs.vh"

module omr_resp_rdt #(
    parameter integer QID_W   = 15,
    parameter integer NUM_QP  = 16384,
    parameter integer ENTRIES = 256,
    parameter integer IW      = $clog2(ENTRIES),
    parameter integer BW      = 339 + QID_W,
    parameter integer TSW     = 2
) (
    input  wire             clk,          // clock
    input  wire             rst,          // synchronous reset, active high
    // Read requests from classify
    input  wire             s_rq_valid,   // request offered
    output wire             s_rq_ready,   // request taken
    input  wire             s_rq_dup,     // duplicate (else a new Read)
    input  wire             s_rq_flush,   // the queue's RQ flush: its entries stop matching
    input  wire [QID_W-1:0] s_rq_qid,     // queue
    input  wire [     23:0] s_rq_psn,     // PSN of the request
    input  wire [     23:0] s_rq_npsn,    // PSNs it consumes (new Read)
    input  wire [     63:0] s_rq_va,      // remote address
    input  wire [     31:0] s_rq_rkey,    // rkey
    input  wire [     31:0] s_rq_len,     // bytes
    input  wire [     15:0] s_rq_pd,      // PD of the queue
    input  wire [      2:0] s_rq_mtu,     // MTU_CODE
    input  wire [      3:0] s_rq_depth,   // RD_RESP_DEPTH (0: OMR_RD_DEPTH_MAX)
    input  wire [     23:0] s_rq_msn,     // responder MSN at the request
    input  wire [    143:0] s_rq_cxa,     // ACK addressing fields
    // job-done reports from the generator
    input  wire             s_dn_valid,   // report offered
    output wire             s_dn_ready,   // report taken
    input  wire [   IW-1:0] s_dn_idx,     // entry whose job finished
    input  wire [QID_W-1:0] s_dn_qid,     // its queue
    input  wire             s_dn_rf,      // the job was a deferred refusal
    // NAKs of the responder's tail, each held in a slot of omr_resp_nakq
    input  wire             s_tn_valid,   // NAK offered
    output wire             s_tn_ready,   // taken
    input  wire [QID_W-1:0] s_tn_qid,     // its queue
    input  wire [  TSW-1:0] s_tn_slot,    // its slot
    output wire             m_tnd_valid,  // decided at D without a job (pulse)
    output wire [  TSW-1:0] m_tnd_slot,   // slot
    output wire             m_tnd_send,   // 1: send now (no entry); 0: drop (refusal deferred)
    output wire             m_tnj_valid,  // its deferred job reached the run FIFO head (pulse)
    output wire [  TSW-1:0] m_tnj_slot,   // slot
    // refused requests, to the refusal output (NAK invalid and error report)
    output wire             m_nak_valid,  // refusal offered
    input  wire             m_nak_ready,  // taken
    output wire [QID_W-1:0] m_nak_qid,    // queue
    output wire [     23:0] m_nak_psn,    // PSN of the refused Read
    output wire [     23:0] m_nak_msn,    // responder MSN
    output wire [    143:0] m_nak_cxa,    // ACK addressing fields
    output wire             m_nak_hd,     // send the NAK now (the queue holds no entry)
    // run FIFO to the generator
    output wire             m_job_valid,  // job offered
    input  wire             m_job_ready,  // taken
    output wire [   IW-1:0] m_job_idx,    // entry
    output wire [     23:0] m_job_off,    // first packet: PSN - entry's first PSN
    output wire             m_job_rf,     // deferred refusal (NAK invalid), not a response
    output wire             m_job_stale,  // abandoned replay: report done, send nothing
    // replays abandoned by a recycle (pulse, the cycle after the recycle's D)
    output wire             m_abn_valid,  // the entry's outstanding jobs are abandoned
    output wire [   IW-1:0] m_abn_idx,    // entry
    // jobs the generator puts back after a burst
    input  wire             s_rot_valid,  // job offered
    output wire             s_rot_ready,  // taken
    input  wire [   IW-1:0] s_rot_idx,    // entry
    input  wire [     23:0] s_rot_off,    // next packet
    // entry RAM read port of the generator
    input  wire             rd_en,        // read
    input  wire [   IW-1:0] rd_idx,       // entry
    output wire [   BW-1:0] rd_data,      // fields, one cycle later
    output wire [     47:0] rd_rfd,       // deferred refusal's PSN and MSN, one cycle later
    // status
    output wire             init_done,    // reset sweeps finished
    output wire             ev_accept,    // new Read taken into the table
    output wire             ev_replay,    // duplicate Read queued for replay
    output wire             ev_refuse,    // Read refused (depth, table, window)
    output wire             ev_dup_drop,  // duplicate dropped: two jobs, or before the entries
    output wire             ev_recycle,   // a queue's oldest entry recycled
    output wire             ev_stall      // an operation waits at D
);

  // Job word: {tail NAK, deferred refusal, entry, offset}; a tail NAK's offset holds {queue,
  // slot}.
  localparam integer JW = IW + 26;
  localparam integer QW = (NUM_QP > 2) ? $clog2(NUM_QP) : 1;
  localparam integer DMAX = (ENTRIES < `OMR_RD_DEPTH_MAX) ? ENTRIES : `OMR_RD_DEPTH_MAX;
  localparam integer Q_LAST_I = NUM_QP - 1;
  localparam [QW-1:0] Q_LAST = Q_LAST_I[QW-1:0];
  localparam [QID_W:0] NUM_QP_Q = NUM_QP[QID_W:0];
  // Entries of a queue (0 .. 16) and its jobs outstanding (three per entry and one refusal).
  localparam integer CW = 5;
  localparam integer NJW = 6;
  // Queue-table row: {head, tail, entries, live entries, jobs outstanding, deferred refusal}.
  localparam integer QT_RF = 0;
  localparam integer QT_NJ = 1;
  localparam integer QT_LIVE = QT_NJ + NJW;
  localparam integer QT_CNT = QT_LIVE + CW;
  localparam integer QT_TAIL = QT_CNT + CW;
  localparam integer QT_HEAD = QT_TAIL + IW;
  localparam integer QT_W = QT_HEAD + IW;
  // Refusal output word: {send now, qid, PSN, MSN, ACK fields}.
  localparam integer RF_W = 1 + QID_W + 24 + 24 + 144;
  // Operation kinds
  localparam [1:0] K_NEW = 2'd0;
  localparam [1:0] K_DUP = 2'd1;
  localparam [1:0] K_DONE = 2'd2;
  localparam [1:0] K_FLUSH = 2'd3;
  // Decisions
  localparam [2:0] D_ALLOC = 3'd0;
  localparam [2:0] D_RECYCLE = 3'd1;
  localparam [2:0] D_TAIL = 3'd2;
  localparam [2:0] D_REPLAY = 3'd3;
  localparam [2:0] D_DROP = 3'd4;
  localparam [2:0] D_REFUSE = 3'd5;
  localparam [2:0] D_DONE = 3'd6;
  localparam [2:0] D_FLUSH = 3'd7;
  // Jobs outstanding per entry that a duplicate may add to: the original and one replay, or
  // two replays. A recycle at depth adds its original to at most two abandoned replays.
  localparam [1:0] JC_MAX = 2'd2;

  generate
    if (ENTRIES < 4 || (ENTRIES & (ENTRIES - 1)) != 0 || ENTRIES > 1024) begin : g_bad_entries
      $error("omr_resp_rdt: ENTRIES must be a power of two from 4 to 1024");
    end
    if (IW != $clog2(ENTRIES) || BW != 339 + QID_W) begin : g_bad_widths
      $error("omr_resp_rdt: IW and BW are derived parameters");
    end
    if (NUM_QP < 2 || QW > QID_W || (NUM_QP & (NUM_QP - 1)) != 0) begin : g_bad_num_qp
      $error("omr_resp_rdt: NUM_QP must be a power of two of at least 2 and fit QID_W");
    end
    if (`OMR_RD_DEPTH_MAX > 16) begin : g_bad_depth_max
      $error("omr_resp_rdt: the queue-table counts are sized for depths of at most 16");
    end
    if (TSW < 1 || QID_W + TSW > 24) begin : g_bad_tsw
      $error("omr_resp_rdt: a tail NAK's queue and slot must fit the job's 24-bit offset");
    end
  endgenerate

  // ------------------------------------------------------------------------------------------
  // I: take an operation (done reports first: the table's own for a tail NAK's job, then the
  // generator's; then a tail NAK, then a request) and read its queue-table row.
  // ------------------------------------------------------------------------------------------
  reg              d_v_reg;
  reg              d_first_reg;
  wire             d_go;
  wire             in_take;
  wire             in_dn;
  wire             in_load;
  reg  [      1:0] op_kind_reg;
  reg  [QID_W-1:0] op_qid_reg;
  reg  [     23:0] op_psn_reg;
  reg  [     23:0] op_npsn_reg;
  reg  [     63:0] op_va_reg;
  reg  [     31:0] op_rkey_reg;
  reg  [     31:0] op_len_reg;
  reg  [     15:0] op_pd_reg;
  reg  [      2:0] op_mtu_reg;
  reg  [      3:0] op_depth_reg;
  reg  [     23:0] op_msn_reg;
  reg  [    143:0] op_cxa_reg;
  reg  [   IW-1:0] op_idx_reg;
  reg              op_dnrf_reg;
  reg              op_tn_reg;
  reg  [  TSW-1:0] op_slot_reg;
  reg              idn_pend_reg;
  reg  [   IW-1:0] idn_idx_reg;
  reg  [QID_W-1:0] idn_qid_reg;
  wire             in_idn;
  wire             in_tn;
  wire             dmq_init;
  wire             fl_init;
  reg              sw_done_reg;

  assign init_done  = dmq_init && fl_init && sw_done_reg;
  assign in_take    = init_done && (!d_v_reg || d_go);
  assign in_idn     = in_take && idn_pend_reg;
  assign in_dn      = in_take && !idn_pend_reg && s_dn_valid;
  assign in_tn      = in_take && !idn_pend_reg && !s_dn_valid && s_tn_valid;
  assign in_load    = in_take && (idn_pend_reg || s_dn_valid || s_tn_valid || s_rq_valid);
  assign s_dn_ready = in_take && !idn_pend_reg;
  assign s_tn_ready = in_take && !idn_pend_reg && !s_dn_valid;
  assign s_rq_ready = in_take && !idn_pend_reg && !s_dn_valid && !s_tn_valid;

  always @(posedge clk) begin
    if (rst) begin
      d_v_reg     <= 1'b0;
      d_first_reg <= 1'b0;
    end else begin
      d_v_reg     <= in_load || (d_v_reg && !d_go);
      d_first_reg <= in_load;
    end
  end

  wire [      1:0] in_kind = (in_idn || in_dn) ? K_DONE :
      (in_tn ? K_NEW : (s_rq_flush ? K_FLUSH : (s_rq_dup ? K_DUP : K_NEW)));
  wire [QID_W-1:0] in_qid = in_idn ? idn_qid_reg : (in_dn ? s_dn_qid :
      (in_tn ? s_tn_qid : s_rq_qid));

  always @(posedge clk) begin
    if (in_load) begin
      op_kind_reg  <= in_kind;
      op_qid_reg   <= in_qid;
      op_idx_reg   <= in_idn ? idn_idx_reg : s_dn_idx;
      op_dnrf_reg  <= in_idn || (in_dn && s_dn_rf);
      op_tn_reg    <= in_tn;
      op_slot_reg  <= s_tn_slot;
      op_psn_reg   <= s_rq_psn;
      op_npsn_reg  <= s_rq_npsn;
      op_va_reg    <= s_rq_va;
      op_rkey_reg  <= s_rq_rkey;
      op_len_reg   <= s_rq_len;
      op_pd_reg    <= s_rq_pd;
      op_mtu_reg   <= s_rq_mtu;
      op_depth_reg <= s_rq_depth;
      op_msn_reg   <= s_rq_msn;
      op_cxa_reg   <= s_rq_cxa;
    end
  end

  wire [  QW-1:0] in_q = in_qid[QW-1:0];
  wire [  QW-1:0] op_q = op_qid_reg[QW-1:0];
  // RQ flushes of raw queues pass the table too; raw queues hold no entry.
  wire            op_in_range = ({1'b0, op_qid_reg} < NUM_QP_Q);

  // ------------------------------------------------------------------------------------------
  // Queue table: written in C, and by a sweep after reset. D forwards the row being written in
  // C and the row written in the cycle before (the read in I missed both).
  // ------------------------------------------------------------------------------------------
  reg  [  QW-1:0] sw_cnt_reg;
  reg             c_v_reg;
  reg  [  QW-1:0] c_q_reg;
  reg  [QT_W-1:0] c_row_reg;
  reg             c_hlk_reg;
  wire [QT_W-1:0] c_row;
  reg             lw_v_reg;
  reg  [  QW-1:0] lw_q_reg;
  reg  [QT_W-1:0] lw_row_reg;
  wire [QT_W-1:0] qt_ram;
  reg  [QT_W-1:0] d_qt_reg;
  wire [  IW-1:0] lk_rd;

  always @(posedge clk) begin
    if (rst) begin
      sw_cnt_reg  <= {QW{1'b0}};
      sw_done_reg <= 1'b0;
    end else if (!sw_done_reg) begin
      sw_cnt_reg  <= sw_cnt_reg + {{(QW - 1) {1'b0}}, 1'b1};
      sw_done_reg <= (sw_cnt_reg == Q_LAST);
    end
  end

  // A recycle of a queue with more than one entry takes its new head from the link RAM (the
  // old head's next, read in D).
  assign c_row = c_hlk_reg ? {lk_rd, c_row_reg[QT_HEAD-1:0]} : c_row_reg;

  omr_ram_1r1w #(
      .WIDTH(QT_W),
      .DEPTH(NUM_QP)
  ) u_qt (
      .clk    (clk),
      .wr_en  (!sw_done_reg || c_v_reg),
      .wr_mask(1'b1),
      .wr_addr(sw_done_reg ? c_q_reg : sw_cnt_reg),
      .wr_data(sw_done_reg ? c_row : {QT_W{1'b0}}),
      .rd_en  (in_load),
      .rd_addr(in_q),
      .rd_data(qt_ram)
  );

  always @(posedge clk) begin
    if (rst) begin
      lw_v_reg <= 1'b0;
    end else begin
      lw_v_reg <= c_v_reg;
    end
  end

  always @(posedge clk) begin
    if (c_v_reg) begin
      lw_q_reg   <= c_q_reg;
      lw_row_reg <= c_row;
    end
  end

  wire            c_hit = c_v_reg && (c_q_reg == op_q);
  wire            lw_hit = lw_v_reg && (lw_q_reg == op_q);
  wire [QT_W-1:0] qt_cur = !d_first_reg ? d_qt_reg : c_hit ? c_row : lw_hit ? lw_row_reg : qt_ram;

  // The row as D first saw it is kept while the operation waits or walks: no other operation
  // writes the queue table meanwhile (C drains in D's first cycle).
  always @(posedge clk) begin
    if (d_v_reg) begin
      d_qt_reg <= qt_cur;
    end
  end

  wire [IW-1:0] q_head = qt_cur[QT_HEAD+:IW];
  wire [IW-1:0] q_tail = qt_cur[QT_TAIL+:IW];
  wire [CW-1:0] q_cnt = qt_cur[QT_CNT+:CW];
  wire [CW-1:0] q_live = qt_cur[QT_LIVE+:CW];
  wire [NJW-1:0] q_nj = qt_cur[QT_NJ+:NJW];
  wire q_rf = qt_cur[QT_RF];
  wire q_any = (q_cnt != {CW{1'b0}});
  wire q_busy = (q_nj != {NJW{1'b0}});
  wire [  CW-1:0] q_depth = (op_depth_reg == 4'd0 || {1'b0, op_depth_reg} > DMAX[CW-1:0]) ?
      DMAX[CW-1:0] : {1'b0, op_depth_reg};
  wire q_at_depth = (q_cnt >= q_depth);

  // ------------------------------------------------------------------------------------------
  // Entry state on flops: jobs outstanding (abandoned ones included), the original response
  // still outstanding, the abandoned replays still outstanding, and the deferred-refusal flag
  // that hangs on the queue's newest entry. Written at the end of D, so the next operation's D
  // sees them. A queue's jobs finish in its order, so the first done reports of an entry after
  // a recycle are those of its abandoned replays, and the next is its original's.
  // ------------------------------------------------------------------------------------------
  reg [ENTRIES-1:0] e_rf_reg;
  reg [ENTRIES-1:0] e_org_reg;
  reg [1:0] e_jc_reg[0:ENTRIES-1];
  reg [1:0] e_stl_reg[0:ENTRIES-1];
  wire [1:0] h_jc = e_jc_reg[q_head];
  wire h_rf = e_rf_reg[q_head];
  wire h_org = e_org_reg[q_head];

  // ------------------------------------------------------------------------------------------
  // Walk of a duplicate: D reads the link and PSN rows of its queue's entries from the head,
  // one per cycle (the next address is the link just read); the first count - live entries
  // are stale (flushed). The newest live entry holding the PSN is the match. At the oldest
  // live entry the walk also registers whether the PSN is before that entry's first PSN
  // (serial comparison: bit 23 of the 24-bit difference), the drop case of a duplicate that
  // matches no entry.
  // ------------------------------------------------------------------------------------------
  reg w_run_reg;
  reg w_fin_reg;
  reg [CW-1:0] w_pos_reg;
  reg [IW-1:0] w_idx_reg;
  reg w_hit_reg;
  reg [IW-1:0] w_hit_idx_reg;
  reg [23:0] w_hit_first_reg;
  reg w_old_reg;
  wire [47:0] ps_rd;
  wire [23:0] ps_first = ps_rd[24+:24];
  wire [23:0] ps_npsn = ps_rd[0+:24];
  wire [23:0] w_dist = op_psn_reg - ps_first;
  wire w_live = (w_pos_reg >= q_cnt - q_live);
  wire w_match = w_run_reg && w_live && (w_dist < ps_npsn);
  wire w_last = (w_pos_reg == q_cnt - {{(CW - 1) {1'b0}}, 1'b1});
  wire w_oldest = w_run_reg && (w_pos_reg == q_cnt - q_live);
  wire w_need = (op_kind_reg == K_DUP) && op_in_range && q_any && (q_live != {CW{1'b0}});
  wire w_start = d_v_reg && d_first_reg && w_need;
  wire [IW-1:0] lk_rd_addr = w_run_reg ? lk_rd : q_head;

  always @(posedge clk) begin
    if (rst) begin
      w_run_reg <= 1'b0;
      w_fin_reg <= 1'b0;
    end else begin
      w_run_reg <= w_start || (w_run_reg && !w_last);
      w_fin_reg <= (w_run_reg && w_last) || (w_fin_reg && !d_go);
    end
  end

  always @(posedge clk) begin
    if (w_start) begin
      w_pos_reg <= {CW{1'b0}};
      w_idx_reg <= q_head;
    end else if (w_run_reg) begin
      w_pos_reg <= w_pos_reg + {{(CW - 1) {1'b0}}, 1'b1};
      w_idx_reg <= lk_rd;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      w_hit_reg <= 1'b0;
    end else if (in_load) begin
      w_hit_reg <= 1'b0;
    end else if (w_match) begin
      w_hit_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (w_match) begin
      w_hit_idx_reg   <= w_idx_reg;
      w_hit_first_reg <= ps_first;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      w_old_reg <= 1'b0;
    end else if (in_load) begin
      w_old_reg <= 1'b0;
    end else if (w_oldest) begin
      w_old_reg <= w_dist[23];
    end
  end

  // ------------------------------------------------------------------------------------------
  // D: decide. A duplicate that walks is decided once its walk has finished.
  // ------------------------------------------------------------------------------------------
  wire          fl_valid;
  wire [IW-1:0] fl_idx;
  wire [   1:0] hit_jc = e_jc_reg[w_hit_idx_reg];
  wire          dec_ready = !w_start && !w_run_reg && (!w_need || w_fin_reg);
  reg  [   2:0] dec;
  reg  [IW-1:0] dec_idx;

  // A refusal of a queue that holds an entry hangs on its newest entry; so does a tail NAK.
  // A duplicate that matches no live entry is dropped when its PSN is before the oldest live
  // entry's: the queue holds every Read after that entry's, so an earlier PSN names a Read
  // the table recycled, which its requester has completed at the queue's depth and may have
  // completed below it (Window); a PSN from the oldest entry's on that matches none carried no
  // Read and is refused.
  always @* begin
    dec     = D_REFUSE;
    dec_idx = q_tail;
    case (op_kind_reg)
      K_DONE: begin
        dec     = D_DONE;
        dec_idx = op_idx_reg;
      end
      K_FLUSH: dec = D_FLUSH;
      K_DUP: begin
        if (w_hit_reg && hit_jc < JC_MAX) begin
          dec     = D_REPLAY;
          dec_idx = w_hit_idx_reg;
        end else if (w_hit_reg || w_old_reg) begin
          dec     = D_DROP;
          dec_idx = w_hit_idx_reg;
        end
      end
      // At its depth the queue's requester has completed its oldest Read (it keeps at most
      // depth Reads unanswered and completes them in order), so a replay of it is abandoned;
      // below its depth (the table full) the oldest may still be awaited and is recycled only
      // without a job.
      default: begin
        if (!q_at_depth && fl_valid) begin
          dec     = D_ALLOC;
          dec_idx = fl_idx;
        end else if (q_any && !h_rf && (h_jc == 2'd0 || (q_at_depth && !h_org))) begin
          dec     = D_RECYCLE;
          dec_idx = q_head;
        end
      end
    endcase
    if (op_tn_reg) begin
      dec     = D_TAIL;
      dec_idx = q_tail;
    end
  end

  wire u_new = (dec == D_ALLOC) || (dec == D_RECYCLE);
  wire u_rfj = (dec == D_REFUSE) && q_any && !q_rf;
  // A tail NAK of a queue that holds an entry and no deferred refusal becomes its queue's
  // deferred job; with no entry it is sent now (no read response of the queue can exist); with
  // a deferred refusal it is dropped (that refusal's NAK has an earlier PSN).
  wire u_tjob = (dec == D_TAIL) && q_any && !q_rf;
  wire u_rfa = u_rfj || u_tjob;
  wire u_job = u_new || (dec == D_REPLAY) || u_rfa;
  wire [23:0] u_off = (dec == D_REPLAY) ? (op_psn_reg - w_hit_first_reg) :
      (u_tjob ? {{(24 - QID_W - TSW) {1'b0}}, op_qid_reg, op_slot_reg} : 24'd0);
  wire enq_ready;
  wire deq_ready;
  wire ring_s_ready;
  wire rf_s_ready;
  wire deq_rsp_valid;
  wire deq_rsp_empty;
  wire [JW-1:0] deq_rsp_data;
  // A job dequeued two cycles after its done report enters the run FIFO without a ready; a job
  // of D for an idle queue waits for that cycle.
  wire deq_push = deq_rsp_valid && !deq_rsp_empty;
  wire job_ok = q_busy ? enq_ready : (ring_s_ready && !deq_push);
  wire d_ok = dec_ready && (!u_job || job_ok) && ((dec != D_REFUSE) || rf_s_ready) &&
      ((dec != D_DONE) || deq_ready);

  assign d_go = d_v_reg && d_ok;

  wire            d_push = d_go && u_job && !q_busy;

  // ------------------------------------------------------------------------------------------
  // The queue's next row, written in C (the recycled head's next comes from the link RAM).
  // ------------------------------------------------------------------------------------------
  reg  [QT_W-1:0] nrow;
  reg             nrow_hlk;
  wire [  CW-1:0] cnt_p1 = q_cnt + {{(CW - 1) {1'b0}}, 1'b1};
  wire [  CW-1:0] live_p1 = q_live + {{(CW - 1) {1'b0}}, 1'b1};
  wire [ NJW-1:0] nj_p1 = q_nj + {{(NJW - 1) {1'b0}}, 1'b1};
  wire [ NJW-1:0] nj_m1 = q_nj - {{(NJW - 1) {1'b0}}, 1'b1};

  always @* begin
    nrow     = qt_cur;
    nrow_hlk = 1'b0;
    case (dec)
      D_ALLOC: begin
        nrow[QT_HEAD+:IW] = q_any ? q_head : fl_idx;
        nrow[QT_TAIL+:IW] = fl_idx;
        nrow[QT_CNT+:CW]  = cnt_p1;
        nrow[QT_LIVE+:CW] = live_p1;
        nrow[QT_NJ+:NJW]  = nj_p1;
      end
      D_RECYCLE: begin
        nrow_hlk          = (q_cnt != {{(CW - 1) {1'b0}}, 1'b1});
        nrow[QT_TAIL+:IW] = q_head;
        nrow[QT_LIVE+:CW] = (q_live == q_cnt) ? q_cnt : live_p1;
        nrow[QT_NJ+:NJW]  = nj_p1;
      end
      D_REPLAY: nrow[QT_NJ+:NJW] = nj_p1;
      D_REFUSE, D_TAIL: begin
        if (u_rfa) begin
          nrow[QT_NJ+:NJW] = nj_p1;
          nrow[QT_RF]      = 1'b1;
        end
      end
      D_DONE: begin
        nrow[QT_NJ+:NJW] = nj_m1;
        if (op_dnrf_reg) begin
          nrow[QT_RF] = 1'b0;
        end
      end
      D_FLUSH:  nrow[QT_LIVE+:CW] = {CW{1'b0}};
      default:  ;
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      c_v_reg <= 1'b0;
    end else begin
      c_v_reg <= d_go && op_in_range;
    end
  end

  always @(posedge clk) begin
    if (d_go) begin
      c_q_reg   <= op_q;
      c_row_reg <= nrow;
      c_hlk_reg <= nrow_hlk;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Entry flops, written in D.
  // ------------------------------------------------------------------------------------------
  genvar g;
  generate
    for (g = 0; g < ENTRIES; g = g + 1) begin : g_ent
      wire sel = (dec_idx == g[IW-1:0]);

      always @(posedge clk) begin
        if (rst) begin
          e_jc_reg[g]  <= 2'd0;
          e_stl_reg[g] <= 2'd0;
          e_org_reg[g] <= 1'b0;
          e_rf_reg[g]  <= 1'b0;
        end else if (d_go && sel) begin
          case (dec)
            D_ALLOC: begin
              e_jc_reg[g]  <= 2'd1;
              e_stl_reg[g] <= 2'd0;
              e_org_reg[g] <= 1'b1;
              e_rf_reg[g]  <= 1'b0;
            end
            // The jobs still outstanding are replays of the old Read: abandoned.
            D_RECYCLE: begin
              e_jc_reg[g]  <= e_jc_reg[g] + 2'd1;
              e_stl_reg[g] <= e_jc_reg[g];
              e_org_reg[g] <= 1'b1;
              e_rf_reg[g]  <= 1'b0;
            end
            D_REPLAY: e_jc_reg[g] <= e_jc_reg[g] + 2'd1;
            D_DONE: begin
              if (op_dnrf_reg) begin
                e_rf_reg[g] <= 1'b0;
              end else begin
                e_jc_reg[g] <= e_jc_reg[g] - 2'd1;
                if (e_stl_reg[g] != 2'd0) begin
                  e_stl_reg[g] <= e_stl_reg[g] - 2'd1;
                end else begin
                  e_org_reg[g] <= 1'b0;
                end
              end
            end
            D_REFUSE, D_TAIL: begin
              if (u_rfa) begin
                e_rf_reg[g] <= 1'b1;
              end
            end
            default:  ;
          endcase
        end
      end
    end
  endgenerate

  // Free entries: taken by an allocation, never returned (entries are recycled per queue).
  /* verilator lint_off PINCONNECTEMPTY */
  omr_free_list #(
      .DEPTH(ENTRIES)
  ) u_free (
      .clk        (clk),
      .rst        (rst),
      .alloc_valid(fl_valid),
      .alloc_ready(d_go && dec == D_ALLOC),
      .alloc_idx  (fl_idx),
      .free_valid (1'b0),
      .free_idx   ({IW{1'b0}}),
      .free_count (),
      .init_done  (fl_init)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ------------------------------------------------------------------------------------------
  // Entry RAMs, written in D. Link: an appended or recycled entry is linked behind the queue's
  // old tail (a recycled entry's own link is stale; the count bounds every walk). A read in D
  // sees every earlier operation's write (those were made in earlier cycles).
  // ------------------------------------------------------------------------------------------
  wire lk_we = d_go && q_any && ((dec == D_ALLOC) || (dec == D_RECYCLE && nrow_hlk));

  omr_ram_1r1w #(
      .WIDTH(IW),
      .DEPTH(ENTRIES)
  ) u_link (
      .clk    (clk),
      .wr_en  (lk_we),
      .wr_mask(1'b1),
      .wr_addr(q_tail),
      .wr_data(dec_idx),
      .rd_en  (d_v_reg),
      .rd_addr(lk_rd_addr),
      .rd_data(lk_rd)
  );

  omr_ram_1r1w #(
      .WIDTH(48),
      .DEPTH(ENTRIES)
  ) u_psn (
      .clk    (clk),
      .wr_en  (d_go && u_new),
      .wr_mask(1'b1),
      .wr_addr(dec_idx),
      .wr_data({op_psn_reg, op_npsn_reg}),
      .rd_en  (d_v_reg),
      .rd_addr(lk_rd_addr),
      .rd_data(ps_rd)
  );

  // Entry fields for the generator, written when an entry is (re)filled.
  omr_ram_1r1w #(
      .WIDTH(BW),
      .DEPTH(ENTRIES)
  ) u_ram (
      .clk(clk),
      .wr_en(d_go && u_new),
      .wr_mask(1'b1),
      .wr_addr(dec_idx),
      .wr_data({
        op_qid_reg,
        op_psn_reg,
        op_va_reg,
        op_rkey_reg,
        op_len_reg,
        op_pd_reg,
        op_mtu_reg,
        op_msn_reg,
        op_cxa_reg
      }),
      .rd_en(rd_en),
      .rd_addr(rd_idx),
      .rd_data(rd_data)
  );

  // Deferred refusals' PSN and MSN, one row per entry (a queue has at most one deferred
  // refusal, on one of its entries).
  omr_ram_1r1w #(
      .WIDTH(48),
      .DEPTH(ENTRIES)
  ) u_rf_ram (
      .clk    (clk),
      .wr_en  (d_go && u_rfj),
      .wr_mask(1'b1),
      .wr_addr(dec_idx),
      .wr_data({op_psn_reg, op_msn_reg}),
      .rd_en  (rd_en),
      .rd_addr(rd_idx),
      .rd_data(rd_rfd)
  );

  // ------------------------------------------------------------------------------------------
  // Jobs. Per-queue job FIFOs: at most three jobs per entry (two abandoned replays and the
  // original of a recycle) and one deferred refusal per queue that holds an entry exist, so
  // 4 * ENTRIES slots suffice. A queue with jobs outstanding has exactly one of them in the
  // run FIFO, the generator or on its way from the dmq, the others in its dmq FIFO.
  // ------------------------------------------------------------------------------------------
  wire [JW-1:0] d_job = {u_tjob, u_rfa, dec_idx, u_off};

  /* verilator lint_off PINCONNECTEMPTY */
  omr_dmq #(
      .NUM_Q(NUM_QP),
      .DEPTH(4 * ENTRIES),
      .WIDTH(JW)
  ) u_dmq (
      .clk         (clk),
      .rst         (rst),
      .s_enq_valid (d_v_reg && dec_ready && u_job && q_busy && (!u_rfj || rf_s_ready)),
      .s_enq_ready (enq_ready),
      .s_enq_qid   (op_q),
      .s_enq_data  (d_job),
      .s_deq_valid (d_v_reg && dec_ready && dec == D_DONE),
      .s_deq_ready (deq_ready),
      .s_deq_qid   (op_q),
      .m_deq_valid (deq_rsp_valid),
      .m_deq_empty (deq_rsp_empty),
      .m_deq_qid   (),
      .m_deq_data  (deq_rsp_data),
      .s_peek_valid(1'b0),
      .s_peek_ready(),
      .s_peek_qid  ({QW{1'b0}}),
      .m_peek_valid(),
      .m_peek_empty(),
      .m_peek_qid  (),
      .m_peek_data (),
      .free_count  (),
      .init_done   (dmq_init)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Run FIFO: at most one job per queue is in it or in the generator, and every such queue
  // holds an entry, so ENTRIES places suffice. One push per cycle: a dequeued job (no ready),
  // else a job of D, else a job the generator puts back.
  wire d_push_req = d_v_reg && dec_ready && u_job && !q_busy;
  wire ring_push = deq_push || d_push || (s_rot_valid && s_rot_ready);
  wire [JW-1:0] ring_data = deq_push ? deq_rsp_data : d_push ? d_job :
      {2'b00, s_rot_idx, s_rot_off};
  wire [JW-1:0] ring_m_data;
  wire ring_m_valid;
  wire ring_tj = ring_m_data[JW-1];
  // A tail NAK's job at the run FIFO head is the table's, not the generator's: every earlier
  // job of its queue has issued its last response descriptor (a queue's next job enters the run
  // FIFO only after its previous job's done report). The table takes it when its own done
  // report register is free, hands the slot to omr_resp_nakq and reports the job done.
  wire tj_take = ring_m_valid && ring_tj && !idn_pend_reg;

  assign s_rot_ready = ring_s_ready && !deq_push && !d_push_req;

  /* verilator lint_off PINCONNECTEMPTY */
  omr_ram_fifo #(
      .WIDTH(JW),
      .DEPTH(ENTRIES)
  ) u_ring (
      .clk    (clk),
      .rst    (rst),
      .s_valid(ring_push),
      .s_ready(ring_s_ready),
      .s_data (ring_data),
      .m_valid(ring_m_valid),
      .m_ready(ring_tj ? tj_take : m_job_ready),
      .m_data (ring_m_data),
      .count  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign m_job_valid = ring_m_valid && !ring_tj;
  assign m_job_idx   = ring_m_data[24+:IW];
  assign m_job_off   = ring_m_data[0+:24];
  assign m_job_rf    = ring_m_data[JW-2];
  // The head job is its queue's oldest outstanding one, so it is an abandoned replay exactly
  // when its entry still has abandoned replays outstanding (a deferred refusal is queued after
  // them). A job taken in the cycle of the recycle's D is abandoned by m_abn instead.
  assign m_job_stale = !m_job_rf && (e_stl_reg[m_job_idx] != 2'd0);

  // Replays of a recycled entry may be in the generator: it ends them (the next packet is not
  // issued) and reports them done.
  reg          abn_v_reg;
  reg [IW-1:0] abn_idx_reg;

  always @(posedge clk) begin
    if (rst) begin
      abn_v_reg <= 1'b0;
    end else begin
      abn_v_reg <= d_go && (dec == D_RECYCLE) && (h_jc != 2'd0);
    end
  end

  always @(posedge clk) begin
    if (d_go) begin
      abn_idx_reg <= dec_idx;
    end
  end

  assign m_abn_valid = abn_v_reg;
  assign m_abn_idx   = abn_idx_reg;

  always @(posedge clk) begin
    if (rst) begin
      idn_pend_reg <= 1'b0;
    end else begin
      idn_pend_reg <= tj_take || (idn_pend_reg && !in_take);
    end
  end

  always @(posedge clk) begin
    if (tj_take) begin
      idn_idx_reg <= ring_m_data[24+:IW];
      idn_qid_reg <= ring_m_data[TSW+:QID_W];
    end
  end

  assign m_tnj_valid = tj_take;
  assign m_tnj_slot  = ring_m_data[0+:TSW];
  assign m_tnd_valid = d_go && (dec == D_TAIL) && !u_tjob;
  assign m_tnd_slot  = op_slot_reg;
  assign m_tnd_send  = !q_any;

  // ------------------------------------------------------------------------------------------
  // Refusals: every one sends its error report; the NAK goes with it only when the queue holds
  // no entry (it never had a read response), else the deferred job carries it, or it is
  // dropped when the queue already has one deferred (its NAK, for an earlier PSN, ends the
  // connection at the requester). The skid buffer keeps the output held while D moves on.
  // ------------------------------------------------------------------------------------------
  wire [RF_W-1:0] rf_m_data;

  omr_skid_buf #(
      .WIDTH(RF_W)
  ) u_rf_out (
      .clk    (clk),
      .rst    (rst),
      .s_valid(d_go && dec == D_REFUSE),
      .s_ready(rf_s_ready),
      .s_data ({!q_any, op_qid_reg, op_psn_reg, op_msn_reg, op_cxa_reg}),
      .m_valid(m_nak_valid),
      .m_ready(m_nak_ready),
      .m_data (rf_m_data)
  );

  assign m_nak_hd    = rf_m_data[RF_W-1];
  assign m_nak_qid   = rf_m_data[192+:QID_W];
  assign m_nak_psn   = rf_m_data[168+:24];
  assign m_nak_msn   = rf_m_data[144+:24];
  assign m_nak_cxa   = rf_m_data[0+:144];

  // Events (the caller registers them)
  assign ev_accept   = d_go && u_new;
  assign ev_replay   = d_go && (dec == D_REPLAY);
  assign ev_refuse   = d_go && (dec == D_REFUSE);
  assign ev_dup_drop = d_go && (dec == D_DROP);
  assign ev_recycle  = d_go && (dec == D_RECYCLE);
  assign ev_stall    = d_v_reg && dec_ready && !d_ok;

endmodule
