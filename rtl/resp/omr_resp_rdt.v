// omr_resp_rdt: responder read-request table.
// Function: ENTRIES entries, each one Read request of one queue (qid, first PSN, PSN count on
//   flops for the lookup; VA, rkey, length, PD, MTU, MSN and the ACK addressing fields in a
//   1R1W RAM read by the generator). Each queue keeps its newest Reads up to its depth in
//   arrival order (rank 0 oldest). Operations, one at a time through L (compare every entry),
//   D (select the matching entries, decide) and U (apply): a new Read takes a free entry, or
//   recycles the queue's oldest entry once its responses are all sent, or is refused; a
//   duplicate Read whose PSN falls in an entry of its queue becomes a replay job from that PSN,
//   otherwise it is refused; a job-done report releases the entry and starts the queue's next
//   job. A refusal sends its error report at once; its NAK goes at once only for a queue with
//   no entry, else it becomes a deferred-refusal job in the queue's order (one per queue). A job (entry, PSN offset) goes to the generator's run FIFO when its queue has no job
//   outstanding, otherwise to the queue's FIFO in an omr_dmq, so the generator holds at most
//   one job per queue and serves each queue's jobs in arrival order.
// Latency: an operation takes three cycles (L, D, U) plus any wait at U for the dmq or the
//   refusal output; the next starts in the cycle after U. A job reaches the run FIFO at U, or
//   two cycles after the U of the done report that dequeues it.
// Handshakes: s_rq, s_dn, m_nak, m_job, s_rot valid/ready; the RAM read port has no handshake
//   (one-cycle latency). Done reports are taken before new requests.
`include "omr_defs.vh"

module omr_resp_rdt #(
    parameter integer QID_W   = 15,
    parameter integer NUM_QP  = 16384,
    parameter integer ENTRIES = 256,
    parameter integer IW      = $clog2(ENTRIES),
    parameter integer BW      = 339 + QID_W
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
    output wire             ev_dup_drop,  // duplicate dropped: its entry has two jobs
    output wire             ev_recycle,   // a queue's oldest entry recycled
    output wire             ev_stall      // an operation waits at U
);

  localparam integer JW = IW + 25;
  localparam integer QW = (NUM_QP > 2) ? $clog2(NUM_QP) : 1;
  localparam integer DMAX = (ENTRIES < `OMR_RD_DEPTH_MAX) ? ENTRIES : `OMR_RD_DEPTH_MAX;
  // Operation kinds
  localparam [1:0] K_NEW = 2'd0;
  localparam [1:0] K_DUP = 2'd1;
  localparam [1:0] K_DONE = 2'd2;
  localparam [1:0] K_FLUSH = 2'd3;
  // Decisions
  localparam [2:0] D_ALLOC = 3'd0;
  localparam [2:0] D_RECYCLE = 3'd1;
  localparam [2:0] D_REUSE = 3'd2;
  localparam [2:0] D_REPLAY = 3'd3;
  localparam [2:0] D_DROP = 3'd4;
  localparam [2:0] D_REFUSE = 3'd5;
  localparam [2:0] D_DONE = 3'd6;
  localparam [2:0] D_FLUSH = 3'd7;
  // Jobs outstanding per entry: the original and one replay, or two replays.
  localparam [1:0] JC_MAX = 2'd2;

  generate
    if (ENTRIES < 4 || (ENTRIES & (ENTRIES - 1)) != 0 || ENTRIES > 1024) begin : g_bad_entries
      $error("omr_resp_rdt: ENTRIES must be a power of two from 4 to 1024");
    end
    if (IW != $clog2(ENTRIES) || BW != 339 + QID_W) begin : g_bad_widths
      $error("omr_resp_rdt: IW and BW are derived parameters");
    end
    if (NUM_QP < 2 || QW > QID_W) begin : g_bad_num_qp
      $error("omr_resp_rdt: NUM_QP must be at least 2 and fit QID_W");
    end
  endgenerate

  // ------------------------------------------------------------------------------------------
  // Operation registers (loaded when the pipeline is empty)
  // ------------------------------------------------------------------------------------------
  reg              l_v_reg;
  reg              d_v_reg;
  reg              u_v_reg;
  wire             u_go;
  wire             op_take;
  wire             op_dn;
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
  wire             dmq_init;
  wire             fl_init;

  assign init_done  = dmq_init && fl_init;
  assign op_take    = init_done && !l_v_reg && !d_v_reg && !u_v_reg;
  assign op_dn      = op_take && s_dn_valid;
  assign s_dn_ready = op_take;
  assign s_rq_ready = op_take && !s_dn_valid;

  always @(posedge clk) begin
    if (rst) begin
      l_v_reg <= 1'b0;
      d_v_reg <= 1'b0;
      u_v_reg <= 1'b0;
    end else begin
      l_v_reg <= op_take && (s_dn_valid || s_rq_valid);
      d_v_reg <= l_v_reg;
      u_v_reg <= d_v_reg || (u_v_reg && !u_go);
    end
  end

  always @(posedge clk) begin
    if (op_take && (s_dn_valid || s_rq_valid)) begin
      op_kind_reg  <= op_dn ? K_DONE : (s_rq_flush ? K_FLUSH : (s_rq_dup ? K_DUP : K_NEW));
      op_qid_reg   <= op_dn ? s_dn_qid : s_rq_qid;
      op_idx_reg   <= s_dn_idx;
      op_dnrf_reg  <= op_dn && s_dn_rf;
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

  // ------------------------------------------------------------------------------------------
  // Entry lookup state (flops): valid, queue, PSN range, rank in the queue, newest flag, jobs
  // ------------------------------------------------------------------------------------------
  reg  [ENTRIES-1:0] e_v_reg;
  reg  [ENTRIES-1:0] e_last_reg;
  // A deferred refusal of the entry's queue is queued as a job (at most one per queue).
  reg  [ENTRIES-1:0] e_rf_reg;
  reg  [  QID_W-1:0] e_qid_reg  [0:ENTRIES-1];
  reg  [       23:0] e_first_reg[0:ENTRIES-1];
  reg  [       23:0] e_npsn_reg [0:ENTRIES-1];
  reg  [        3:0] e_rank_reg [0:ENTRIES-1];
  reg  [        1:0] e_jc_reg   [0:ENTRIES-1];

  // L: compare the operation with every entry.
  wire [ENTRIES-1:0] l_qm;
  wire [ENTRIES-1:0] l_hit;
  wire [ENTRIES-1:0] l_old;
  wire [ENTRIES-1:0] l_busy;
  reg  [ENTRIES-1:0] d_qm_reg;
  reg  [ENTRIES-1:0] d_hit_reg;
  reg  [ENTRIES-1:0] d_old_reg;
  reg  [ENTRIES-1:0] d_lst_reg;
  reg                d_busy_reg;
  reg                d_rf_reg;

  genvar g;
  generate
    for (g = 0; g < ENTRIES; g = g + 1) begin : g_cmp
      wire [23:0] psn_dist = op_psn_reg - e_first_reg[g];
      assign l_qm[g]   = e_v_reg[g] && (e_qid_reg[g] == op_qid_reg);
      assign l_hit[g]  = l_qm[g] && (psn_dist < e_npsn_reg[g]);
      assign l_old[g]  = l_qm[g] && (e_rank_reg[g] == 4'd0);
      assign l_busy[g] = l_qm[g] && (e_jc_reg[g] != 2'd0 || e_rf_reg[g]);
    end
  endgenerate

  always @(posedge clk) begin
    if (l_v_reg) begin
      d_qm_reg   <= l_qm;
      d_hit_reg  <= l_hit;
      d_old_reg  <= l_old;
      d_lst_reg  <= l_qm & e_last_reg;
      d_busy_reg <= |l_busy;
      d_rf_reg   <= |(l_qm & e_rf_reg);
    end
  end

  // ------------------------------------------------------------------------------------------
  // D: select the matching entries (each vector is one-hot or zero) and decide.
  // ------------------------------------------------------------------------------------------
  reg     [IW-1:0] hit_idx;
  reg     [IW-1:0] old_idx;
  reg     [   3:0] lst_rank;
  reg     [   1:0] hit_jc;
  reg     [  23:0] hit_first;
  reg     [   1:0] old_jc;
  reg              hit_rf;
  reg              old_rf;
  reg     [IW-1:0] lst_idx;
  integer          i;

  always @* begin
    hit_idx   = {IW{1'b0}};
    old_idx   = {IW{1'b0}};
    lst_rank  = 4'd0;
    hit_jc    = 2'd0;
    hit_first = 24'd0;
    old_jc    = 2'd0;
    hit_rf    = 1'b0;
    old_rf    = 1'b0;
    lst_idx   = {IW{1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (d_hit_reg[i]) begin
        hit_idx   = hit_idx | i[IW-1:0];
        hit_jc    = hit_jc | e_jc_reg[i];
        hit_first = hit_first | e_first_reg[i];
        hit_rf    = hit_rf | e_rf_reg[i];
      end
      if (d_old_reg[i]) begin
        old_idx = old_idx | i[IW-1:0];
        old_jc  = old_jc | e_jc_reg[i];
        old_rf  = old_rf | e_rf_reg[i];
      end
      if (d_lst_reg[i]) begin
        lst_rank = lst_rank | e_rank_reg[i];
        lst_idx  = lst_idx | i[IW-1:0];
      end
    end
  end

  wire hit_any = |d_hit_reg;
  wire old_any = |d_old_reg;
  wire q_any = |d_qm_reg;
  // Entries of the queue: the newest entry's rank plus one (ranks are 0 .. count-1).
  wire [4:0] q_cnt = (|d_qm_reg) ? ({1'b0, lst_rank} + 5'd1) : 5'd0;
  wire [   4:0] q_depth = (op_depth_reg == 4'd0 || {1'b0, op_depth_reg} > DMAX[4:0]) ?
      DMAX[4:0] : {1'b0, op_depth_reg};
  wire fl_valid;
  wire [IW-1:0] fl_idx;
  reg [2:0] dec;
  reg [IW-1:0] dec_idx;

  // A refusal of a queue that holds an entry is deferred behind the queue's jobs and hangs on
  // its newest entry; one of a queue that holds none is sent at once.
  always @* begin
    dec     = D_REFUSE;
    dec_idx = q_any ? lst_idx : old_idx;
    case (op_kind_reg)
      K_DONE: begin
        dec     = D_DONE;
        dec_idx = op_idx_reg;
      end
      K_FLUSH: dec = D_FLUSH;
      K_DUP: begin
        if (hit_any && hit_jc < JC_MAX) begin
          dec     = D_REPLAY;
          dec_idx = hit_idx;
        end else if (hit_any) begin
          dec     = D_DROP;
          dec_idx = hit_idx;
        end
      end
      default: begin
        // A new Read inside a kept entry's range (the PSN space wrapped): reuse that entry.
        if (hit_any) begin
          if (hit_jc == 2'd0 && !hit_rf) begin
            dec     = D_REUSE;
            dec_idx = hit_idx;
          end
        end else if (q_cnt < q_depth && fl_valid) begin
          dec     = D_ALLOC;
          dec_idx = fl_idx;
        end else if (old_any && old_jc == 2'd0 && !old_rf) begin
          dec     = D_RECYCLE;
          dec_idx = old_idx;
        end
      end
    endcase
  end

  reg [        2:0] u_dec_reg;
  reg [     IW-1:0] u_idx_reg;
  reg [       23:0] u_off_reg;
  reg [        3:0] u_rank_reg;
  reg               u_busy_reg;
  reg [ENTRIES-1:0] u_qm_reg;
  reg [ENTRIES-1:0] u_lst_reg;
  reg               u_rfj_reg;
  reg               u_qany_reg;

  always @(posedge clk) begin
    if (d_v_reg) begin
      u_dec_reg  <= dec;
      u_idx_reg  <= dec_idx;
      u_off_reg  <= (op_kind_reg == K_DUP) ? (op_psn_reg - hit_first) : 24'd0;
      u_rank_reg <= (dec == D_RECYCLE) ? (q_cnt[3:0] - 4'd1) : q_cnt[3:0];
      u_busy_reg <= d_busy_reg;
      u_qm_reg   <= d_qm_reg;
      u_lst_reg  <= d_lst_reg;
      u_rfj_reg  <= (dec == D_REFUSE) && q_any && !d_rf_reg;
      u_qany_reg <= q_any;
    end
  end

  // ------------------------------------------------------------------------------------------
  // U: apply. A job goes to the run FIFO when its queue has none outstanding, else to the
  // queue's FIFO; a done report dequeues the queue's next job.
  // ------------------------------------------------------------------------------------------
  wire u_new = (u_dec_reg == D_ALLOC) || (u_dec_reg == D_RECYCLE) || (u_dec_reg == D_REUSE);
  // A deferred refusal is a job as well (u_rfj_reg only with D_REFUSE); it also sends the
  // error report, so its job and its report go in the same cycle.
  wire u_rfj = (u_dec_reg == D_REFUSE) && u_rfj_reg;
  wire u_job = u_new || (u_dec_reg == D_REPLAY) || u_rfj;
  wire enq_ready;
  wire deq_ready;
  wire ring_s_ready;
  wire job_ok = u_busy_reg ? enq_ready : ring_s_ready;
  wire u_ok = u_job ? (job_ok && (!u_rfj || m_nak_ready)) :
      (u_dec_reg == D_DONE) ? deq_ready :
      (u_dec_reg == D_REFUSE) ? m_nak_ready : 1'b1;
  assign u_go = u_v_reg && u_ok;

  wire u_push = u_go && u_job && !u_busy_reg;

  // Per entry: control state (reset) and the lookup fields (written when the entry is filled).
  generate
    for (g = 0; g < ENTRIES; g = g + 1) begin : g_ent
      wire sel = (u_idx_reg == g[IW-1:0]);

      always @(posedge clk) begin
        if (rst) begin
          e_v_reg[g]    <= 1'b0;
          e_last_reg[g] <= 1'b0;
          e_rank_reg[g] <= 4'd0;
          e_jc_reg[g]   <= 2'd0;
          e_rf_reg[g]   <= 1'b0;
        end else if (u_go && sel) begin
          case (u_dec_reg)
            D_ALLOC, D_RECYCLE: begin
              e_v_reg[g]    <= 1'b1;
              e_last_reg[g] <= 1'b1;
              e_rank_reg[g] <= u_rank_reg;
              e_jc_reg[g]   <= 2'd1;
              e_rf_reg[g]   <= 1'b0;
            end
            D_REUSE:  e_jc_reg[g] <= 2'd1;
            D_REPLAY: e_jc_reg[g] <= e_jc_reg[g] + 2'd1;
            D_DONE: begin
              if (op_dnrf_reg) begin
                e_rf_reg[g] <= 1'b0;
              end else begin
                e_jc_reg[g] <= e_jc_reg[g] - 2'd1;
              end
            end
            D_REFUSE: begin
              if (u_rfj_reg) begin
                e_rf_reg[g] <= 1'b1;
              end
            end
            default:  ;
          endcase
        end else if (u_go && (u_dec_reg == D_ALLOC || u_dec_reg == D_RECYCLE)) begin
          // The previous newest entry of the queue is no longer the newest; a recycle moves
          // every other entry of the queue one rank towards the oldest.
          if (u_lst_reg[g]) begin
            e_last_reg[g] <= 1'b0;
          end
          if (u_dec_reg == D_RECYCLE && u_qm_reg[g]) begin
            e_rank_reg[g] <= e_rank_reg[g] - 4'd1;
          end
        end
      end

      // A flush (the queue entered the error state) empties the PSN ranges of the queue's
      // entries: no duplicate of a later connection on the queue matches them, and its new
      // Reads recycle them as usual (jobs in progress read only the RAM fields).
      always @(posedge clk) begin
        if (u_go && u_new && sel) begin
          e_qid_reg[g]   <= op_qid_reg;
          e_first_reg[g] <= op_psn_reg;
          e_npsn_reg[g]  <= op_npsn_reg;
        end else if (u_go && u_dec_reg == D_FLUSH && u_qm_reg[g]) begin
          e_npsn_reg[g] <= 24'd0;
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
      .alloc_ready(u_go && u_dec_reg == D_ALLOC),
      .alloc_idx  (fl_idx),
      .free_valid (1'b0),
      .free_idx   ({IW{1'b0}}),
      .free_count (),
      .init_done  (fl_init)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Entry fields for the generator, written when an entry is (re)filled.
  omr_ram_1r1w #(
      .WIDTH(BW),
      .DEPTH(ENTRIES)
  ) u_ram (
      .clk(clk),
      .wr_en(u_go && u_new),
      .wr_mask(1'b1),
      .wr_addr(u_idx_reg),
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
      .wr_en  (u_go && u_rfj),
      .wr_mask(1'b1),
      .wr_addr(u_idx_reg),
      .wr_data({op_psn_reg, op_msn_reg}),
      .rd_en  (rd_en),
      .rd_addr(rd_idx),
      .rd_data(rd_rfd)
  );

  // Per-queue job FIFOs: at most JC_MAX jobs per entry and one deferred refusal per queue that
  // holds an entry exist, so 3 * ENTRIES slots suffice (4 * ENTRIES, a power of two).
  wire          deq_rsp_valid;
  wire          deq_rsp_empty;
  wire [JW-1:0] deq_rsp_data;

  /* verilator lint_off PINCONNECTEMPTY */
  omr_dmq #(
      .NUM_Q(NUM_QP),
      .DEPTH(4 * ENTRIES),
      .WIDTH(JW)
  ) u_dmq (
      .clk         (clk),
      .rst         (rst),
      .s_enq_valid (u_v_reg && u_job && u_busy_reg && (!u_rfj || m_nak_ready)),
      .s_enq_ready (enq_ready),
      .s_enq_qid   (op_qid_reg[QW-1:0]),
      .s_enq_data  ({u_rfj, u_idx_reg, u_off_reg}),
      .s_deq_valid (u_v_reg && u_dec_reg == D_DONE),
      .s_deq_ready (deq_ready),
      .s_deq_qid   (op_qid_reg[QW-1:0]),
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
  // holds an entry (a deferred refusal too), so ENTRIES places suffice. Pushes: a dequeued job (no ready; it never
  // meets a U push, which comes at least three cycles after the U that dequeued), a U push,
  // then a job the generator puts back.
  wire deq_push = deq_rsp_valid && !deq_rsp_empty;
  wire ring_push = deq_push || u_push || (s_rot_valid && s_rot_ready);
  wire [JW-1:0] ring_data = deq_push ? deq_rsp_data :
      u_push ? {u_rfj, u_idx_reg, u_off_reg} : {1'b0, s_rot_idx, s_rot_off};
  wire [JW-1:0] ring_m_data;

  assign s_rot_ready = ring_s_ready && !deq_push && !(u_v_reg && u_job && !u_busy_reg);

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
      .m_valid(m_job_valid),
      .m_ready(m_job_ready),
      .m_data (ring_m_data),
      .count  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign m_job_idx   = ring_m_data[24+:IW];
  assign m_job_off   = ring_m_data[0+:24];
  assign m_job_rf    = ring_m_data[JW-1];

  // Refusals: every one sends its error report at U; the NAK goes with it only when the queue
  // holds no entry (it never had a read response), else the deferred job carries it, or it is
  // dropped when the queue already has one deferred (its NAK, for an earlier PSN, ends the
  // connection at the requester).
  assign m_nak_valid = u_v_reg && (u_dec_reg == D_REFUSE) && (!u_rfj || job_ok);
  assign m_nak_hd    = !u_qany_reg;
  assign m_nak_qid   = op_qid_reg;
  assign m_nak_psn   = op_psn_reg;
  assign m_nak_msn   = op_msn_reg;
  assign m_nak_cxa   = op_cxa_reg;

  // Events (the caller registers them)
  assign ev_accept   = u_go && u_new;
  assign ev_replay   = u_go && (u_dec_reg == D_REPLAY);
  assign ev_refuse   = u_go && (u_dec_reg == D_REFUSE);
  assign ev_dup_drop = u_go && (u_dec_reg == D_DROP);
  assign ev_recycle  = u_go && (u_dec_reg == D_RECYCLE);
  assign ev_stall    = u_v_reg && !u_ok;

endmodule
