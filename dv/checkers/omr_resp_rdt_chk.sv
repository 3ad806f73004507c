// omr_resp_rdt_chk: bound checker of omr_resp_rdt (responder read-request table on per-queue
// lists). It keeps its own model of every queue's entries (list in arrival order, each entry's
// PSN range and fill count, deferred-refusal flag, the entries flushed) and of every queue's
// jobs in order (entry, the entry's fill it was made for, original, replay or refusal),
// updated at each operation's D transfer, and checks against it: the queue-table row D decides
// on (head, tail, entries, live entries, jobs outstanding, deferred refusal; after forwarding)
// equals the model's; a new Read's decision is the Window rule's (allocate below the queue's
// depth with an entry free; else recycle the oldest entry when it has no job, or at the depth
// when its original response is done and it has no deferred refusal; else refuse); an
// allocation takes an entry no queue holds; a duplicate's walk finds the model's newest live
// entry holding its PSN, or none; a duplicate's decision is the Window rule's (replay the
// match below two jobs on its entry, drop it at two; with no match, drop a PSN before the
// queue's oldest live entry's first PSN, by serial comparison, else refuse); each done
// report is its queue's oldest job; a job offered to the generator is its queue's oldest and is
// marked abandoned exactly when it was made for an earlier fill of its entry; a job for a busy
// queue never waits for a dmq slot and the run
// FIFO never refuses a push; at most one of its three sources pushes in a cycle. Refusal
// order: a refusal NAK goes straight out only for a queue with no entry and is withheld only
// for a queue with one; a queue has at most one deferred refusal, and its job is done only
// after every job the queue had outstanding when it was deferred; the refusal output holds its
// payload until taken. A tail NAK is sent now only for a queue with no entry, becomes a
// deferred job only for a queue with an entry and no deferred refusal (then on its newest
// entry, done only after the queue's earlier jobs), and is dropped otherwise; its job is never
// offered to the generator and is taken from the run FIFO head only as the queue's next job.
module omr_resp_rdt_chk #(
    parameter integer ENTRIES = 256,
    parameter integer QID_W   = 15,
    parameter integer NUM_QP  = 16384
) (
    input logic                       clk,
    input logic                       rst,
    input logic                       d_v_reg,
    input logic                       d_go,
    input logic                       dec_ready,
    input logic [                1:0] op_kind,
    input logic [          QID_W-1:0] op_qid,
    input logic [               23:0] op_psn,
    input logic [               23:0] op_npsn,
    input logic [$clog2(ENTRIES)-1:0] op_idx,
    input logic                       op_dnrf,
    input logic                       op_tn,
    input logic [                3:0] op_depth,
    input logic [                2:0] dec,
    input logic [$clog2(ENTRIES)-1:0] dec_idx,
    input logic                       u_rfj,
    input logic                       u_tjob,
    input logic                       tnd_valid,
    input logic                       tnd_send,
    input logic                       m_job_valid,
    input logic [$clog2(ENTRIES)-1:0] m_job_idx,
    input logic                       m_job_rf,
    input logic                       m_job_stale,
    input logic                       ring_tj,
    input logic                       nak_now,
    input logic [$clog2(ENTRIES)-1:0] q_head,
    input logic [$clog2(ENTRIES)-1:0] q_tail,
    input logic [                4:0] q_cnt,
    input logic [                4:0] q_live,
    input logic [                5:0] q_nj,
    input logic                       q_rf,
    input logic                       w_hit,
    input logic [$clog2(ENTRIES)-1:0] w_hit_idx,
    input logic [                1:0] hit_jc,
    input logic                       q_busy,
    input logic                       enq_valid,
    input logic                       enq_ready,
    input logic                       dmq_init,
    input logic                       ring_push,
    input logic                       deq_push,
    input logic                       d_push,
    input logic                       rot_push,
    input logic                       ring_s_ready,
    input logic                       m_nak_valid,
    input logic                       m_nak_ready,
    input logic [               23:0] m_nak_psn,
    input logic [          QID_W-1:0] m_nak_qid,
    input logic                       m_nak_hd
);

  localparam integer IW = $clog2(ENTRIES);
  localparam logic [1:0] K_NEW = 2'd0;
  localparam logic [1:0] K_DUP = 2'd1;
  localparam logic [1:0] K_DONE = 2'd2;
  localparam logic [1:0] K_FLUSH = 2'd3;
  localparam logic [2:0] D_ALLOC = 3'd0;
  localparam logic [2:0] D_RECYCLE = 3'd1;
  localparam logic [2:0] D_TAIL = 3'd2;
  localparam logic [2:0] D_REPLAY = 3'd3;
  localparam logic [2:0] D_DROP = 3'd4;
  localparam logic [2:0] D_REFUSE = 3'd5;
  localparam logic [2:0] D_DONE = 3'd6;

  localparam int DMAX = (ENTRIES < 16) ? ENTRIES : 16;
  localparam int J_ORG = 0;
  localparam int J_RPL = 1;
  localparam int J_RF = 2;

  // The model: per queue its entries oldest first and how many of the oldest are stale, and its
  // jobs in order; per entry its owner, PSN range, fill count and deferred-refusal flag.
  typedef struct {
    int unsigned e;
    int unsigned fill;
    int          kind;
  } mjob_t;
  int unsigned m_list [int unsigned] [$];
  int unsigned m_stale[int unsigned];
  mjob_t       m_jobs [int unsigned] [$];
  bit          m_owned[int unsigned];
  int unsigned m_owner[int unsigned];
  int unsigned m_fill [int unsigned];
  int unsigned m_first[int unsigned];
  int unsigned m_npsn [int unsigned];
  bit          m_rf   [int unsigned];
  // Per queue with a deferred refusal: done reports still due before its own.
  int unsigned rf_wait[int unsigned];

  function automatic int unsigned q_jobs(int unsigned q);
    return m_jobs.exists(q) ? m_jobs[q].size() : 0;
  endfunction

  // Jobs outstanding on entry e (responses and replays, abandoned ones included).
  function automatic int unsigned e_jobs(int unsigned e);
    int unsigned n = 0;
    if (m_owner.exists(e) && m_jobs.exists(m_owner[e]))
      foreach (m_jobs[m_owner[e]][k])
      if (m_jobs[m_owner[e]][k].e == e && m_jobs[m_owner[e]][k].kind != J_RF) n++;
    return n;
  endfunction

  // The original response of entry e's current fill is still outstanding.
  function automatic bit e_org(int unsigned e);
    if (m_owner.exists(e) && m_jobs.exists(m_owner[e]))
      foreach (m_jobs[m_owner[e]][k])
      if (m_jobs[m_owner[e]][k].e == e && m_jobs[m_owner[e]][k].kind == J_ORG &&
            m_jobs[m_owner[e]][k].fill == m_fill[e])
        return 1'b1;
    return 1'b0;
  endfunction

  function automatic void add_job(int unsigned q, int unsigned e, int kind);
    if (!m_jobs.exists(q)) m_jobs[q] = {};
    m_jobs[q].push_back('{e: e, fill: m_fill[e], kind: kind});
  endfunction

  function automatic int unsigned q_len(int unsigned q);
    return m_list.exists(q) ? m_list[q].size() : 0;
  endfunction

  function automatic bit q_has_rf(int unsigned q);
    if (m_list.exists(q)) foreach (m_list[q][k]) if (m_rf[m_list[q][k]]) return 1'b1;
    return 1'b0;
  endfunction

  // PSN p is before the first PSN of queue q's oldest live entry (24-bit serial comparison);
  // 0 for a queue with no live entry.
  function automatic bit q_before(int unsigned q, int unsigned p);
    if (!m_list.exists(q) || m_list[q].size() <= int'(m_stale[q])) return 1'b0;
    return ((p - m_first[m_list[q][m_stale[q]]]) & 32'h00ff_ffff) >= 32'h0080_0000;
  endfunction

  // The newest live entry of queue q holding PSN p, or -1.
  function automatic int q_match(int unsigned q, int unsigned p);
    int r = -1;
    if (!m_list.exists(q)) return -1;
    foreach (m_list[q][k]) begin
      int unsigned e = m_list[q][k];
      if (k >= int'(m_stale[q]) && ((p - m_first[e]) & 32'h00ff_ffff) < m_npsn[e]) r = int'(e);
    end
    return r;
  endfunction

  wire         [31:0] q = 32'(op_qid);
  wire                in_range = (q < 32'(NUM_QP));
  wire         [31:0] di = 32'(dec_idx);
  wire         [31:0] wi = 32'(w_hit_idx);
  wire         [31:0] oi = 32'(op_idx);
  wire         [31:0] ji = 32'(m_job_idx);
  int unsigned        depth;
  assign depth = (op_depth == 4'd0 || int'(op_depth) > DMAX) ? DMAX : int'(op_depth);

  // Checks at D, against the model before the operation (one block with the model update
  // below, so the order of the two is fixed).
  always @(posedge clk) begin
    if (!rst && d_v_reg && dec_ready && in_range) begin
      a_row_cnt :
      assert (int'(q_cnt) == q_len(q))
      else
        $error("omr_resp_rdt_chk: queue %0d row shows %0d entries, model %0d", q, q_cnt, q_len(q));
      if (q_len(q) != 0) begin
        a_row_ends :
        assert (int'(q_head) == m_list[q][0] && int'(q_tail) == m_list[q][$])
        else
          $error(
              "omr_resp_rdt_chk: queue %0d row head %0d tail %0d, model %0d and %0d",
              q,
              q_head,
              q_tail,
              m_list[q][0],
              m_list[q][$]
          );
        a_row_live :
        assert (int'(q_live) == q_len(q) - int'(m_stale[q]))
        else
          $error(
              "omr_resp_rdt_chk: queue %0d row shows %0d live entries, model %0d",
              q,
              q_live,
              q_len(
                  q
              ) - int'(m_stale[q])
          );
      end
      a_row_jobs :
      assert (int'(q_nj) == q_jobs(q) && q_rf == q_has_rf(q))
      else
        $error(
            "omr_resp_rdt_chk: queue %0d row shows %0d jobs (refusal %0b), model %0d (%0b)",
            q,
            q_nj,
            q_rf,
            q_jobs(
                q
            ),
            q_has_rf(
                q
            )
        );
      a_busy :
      assert (q_busy == (q_jobs(q) != 0))
      else $error("omr_resp_rdt_chk: queue %0d busy flag differs from its jobs", q);
      if (op_kind == K_DUP) begin
        a_walk :
        assert ((w_hit ? int'(wi) : -1) == q_match(q, 32'(op_psn)))
        else
          $error(
              "omr_resp_rdt_chk: duplicate PSN 0x%06h of queue %0d matched entry %0d, model %0d",
              op_psn,
              q,
              w_hit ? int'(wi) : -1,
              q_match(
                  q, 32'(op_psn)
              )
          );
        if (w_hit) begin
          a_hit_jc :
          assert (int'(hit_jc) == e_jobs(wi))
          else
            $error("omr_resp_rdt_chk: entry %0d job count %0d, model %0d", wi, hit_jc, e_jobs(wi));
        end
      end
    end
    // The job offered to the generator is its queue's oldest; it is abandoned exactly when it
    // was made for an earlier fill of its entry.
    if (!rst && m_job_valid) begin
      automatic
      bit
      ok = m_owner.exists(
          ji
      ) && m_jobs.exists(
          m_owner[ji]
      ) && m_jobs[m_owner[ji]].size() != 0 && m_jobs[m_owner[ji]][0].e == ji &&
          ((m_jobs[m_owner[ji]][0].kind == J_RF) == m_job_rf);
      a_job_oldest :
      assert (ok)
      else $error("omr_resp_rdt_chk: job of entry %0d offered, not its queue's oldest", ji);
      if (ok) begin
        a_job_stale :
        assert (m_job_stale == (m_jobs[m_owner[ji]][0].kind != J_RF &&
                                m_jobs[m_owner[ji]][0].fill != m_fill[ji]))
        else
          $error(
              "omr_resp_rdt_chk: job of entry %0d, abandoned flag %0b, fill %0d of %0d",
              ji,
              m_job_stale,
              m_jobs[m_owner[ji]][0].fill,
              m_fill[ji]
          );
      end
    end
    // The model follows each operation at its D transfer.
    if (rst) begin
      m_list.delete();
      m_stale.delete();
      m_jobs.delete();
      m_owned.delete();
      m_owner.delete();
      m_fill.delete();
      m_first.delete();
      m_npsn.delete();
      m_rf.delete();
      rf_wait.delete();
    end else if (d_go && in_range) begin
      if (!m_list.exists(q)) begin
        m_list[q]  = {};
        m_stale[q] = 0;
      end
      // A new Read: the Window rule, from the model.
      if (op_kind == K_NEW && !op_tn) begin
        automatic bit         at_depth = (q_len(q) >= depth);
        automatic logic [2:0] want = D_REFUSE;
        if (!at_depth && m_owned.size() < ENTRIES) want = D_ALLOC;
        else if (q_len(
                q
            ) != 0 && !m_rf[m_list[q][0]] && (e_jobs(
                m_list[q][0]
            ) == 0 || (at_depth && !e_org(
                m_list[q][0]
            ))))
          want = D_RECYCLE;
        a_new_rule :
        assert (dec == want)
        else
          $error(
              "omr_resp_rdt_chk: new Read, queue %0d (%0d entries, depth %0d): %0d, rule %0d",
              q,
              q_len(
                  q
              ),
              depth,
              dec,
              want
          );
      end
      // A duplicate: the Window rule, from the model.
      if (op_kind == K_DUP) begin
        automatic int         mi = q_match(q, 32'(op_psn));
        automatic logic [2:0] want = D_REFUSE;
        if (mi >= 0) want = (e_jobs(mi) < 2) ? D_REPLAY : D_DROP;
        else if (q_before(q, 32'(op_psn))) want = D_DROP;
        a_dup_rule :
        assert (dec == want)
        else
          $error(
              "omr_resp_rdt_chk: duplicate PSN 0x%06h, queue %0d (match %0d): %0d, rule %0d",
              op_psn,
              q,
              mi,
              dec,
              want
          );
      end
      case (dec)
        D_ALLOC: begin
          a_alloc_free :
          assert (!m_owned.exists(di))
          else $error("omr_resp_rdt_chk: allocation of entry %0d, held by a queue", di);
          m_owned[di] = 1'b1;
          m_owner[di] = q;
          m_fill[di]  = 0;
          m_list[q].push_back(di);
        end
        D_RECYCLE: begin
          a_recycle_oldest :
          assert (m_list[q].size() != 0 && int'(di) == m_list[q][0])
          else $error("omr_resp_rdt_chk: recycle of entry %0d, not queue %0d's oldest", di, q);
          a_refill_done :
          assert (!e_org(di) && !m_rf[di])
          else
            $error(
                "omr_resp_rdt_chk: entry %0d refilled with its response or refusal outstanding", di
            );
          m_fill[di]++;
          void'(m_list[q].pop_front());
          m_list[q].push_back(di);
          if (m_stale[q] != 0) m_stale[q]--;
        end
        default: ;
      endcase
      if (dec == D_ALLOC || dec == D_RECYCLE) begin
        m_first[di] = 32'(op_psn);
        m_npsn[di]  = 32'(op_npsn);
        m_rf[di]    = 1'b0;
        add_job(q, di, J_ORG);
      end
      if (dec == D_REPLAY) begin
        a_replay_bound :
        assert (e_jobs(di) < 2)
        else $error("omr_resp_rdt_chk: replay beyond two jobs on entry %0d", di);
        add_job(q, di, J_RPL);
      end
      if (dec == D_DROP && w_hit) begin
        a_drop_full :
        assert (e_jobs(di) >= 2)
        else
          $error("omr_resp_rdt_chk: duplicate dropped on entry %0d with %0d jobs", di, e_jobs(di));
      end
      if (dec == D_REFUSE) begin
        a_nak_order :
        assert (nak_now == (m_list[q].size() == 0))
        else
          $error(
              "omr_resp_rdt_chk: refusal of queue %0d with %0d entries, NAK now %0b",
              q,
              m_list[q].size(),
              nak_now
          );
        a_rfj :
        assert (u_rfj == (m_list[q].size() != 0 && !q_has_rf(q)))
        else $error("omr_resp_rdt_chk: refusal of queue %0d deferred %0b", q, u_rfj);
        a_rf_newest :
        assert (!u_rfj || int'(di) == m_list[q][$])
        else $error("omr_resp_rdt_chk: deferred refusal not on queue %0d's newest entry", q);
        if (u_rfj) begin
          rf_wait[q] = q_jobs(q);
          m_rf[di]   = 1'b1;
          add_job(q, di, J_RF);
        end
      end
      if (dec == D_TAIL) begin
        a_tail_job :
        assert (u_tjob == (m_list[q].size() != 0 && !q_has_rf(q)))
        else $error("omr_resp_rdt_chk: tail NAK of queue %0d deferred %0b", q, u_tjob);
        a_tail_decided :
        assert (tnd_valid == !u_tjob && (!tnd_valid || tnd_send == (m_list[q].size() == 0)))
        else
          $error(
              "omr_resp_rdt_chk: tail NAK of queue %0d with %0d entries: decided %0b, send %0b",
              q,
              m_list[q].size(),
              tnd_valid,
              tnd_send
          );
        a_tail_newest :
        assert (!u_tjob || int'(di) == m_list[q][$])
        else $error("omr_resp_rdt_chk: tail NAK's job not on queue %0d's newest entry", q);
        if (u_tjob) begin
          rf_wait[q] = q_jobs(q);
          m_rf[di]   = 1'b1;
          add_job(q, di, J_RF);
        end
      end
      if (dec == D_DONE) begin
        a_done_count :
        assert (m_owned.exists(oi) && (op_dnrf ? m_rf[oi] : e_jobs(oi) != 0))
        else $error("omr_resp_rdt_chk: job done for entry %0d without a job", oi);
        a_done_oldest :
        assert (q_jobs(q) != 0 && m_jobs[q][0].e == oi && ((m_jobs[q][0].kind == J_RF) == op_dnrf))
        else $error("omr_resp_rdt_chk: job done for entry %0d, not queue %0d's oldest", oi, q);
        if (q_jobs(q) != 0) void'(m_jobs[q].pop_front());
        if (op_dnrf) begin
          a_rf_after_jobs :
          assert (rf_wait.exists(q) && rf_wait[q] == 0)
          else
            $error(
                "omr_resp_rdt_chk: deferred refusal of queue %0d done with earlier jobs open", q
            );
          rf_wait.delete(q);
          m_rf[oi] = 1'b0;
        end else begin
          if (rf_wait.exists(q) && rf_wait[q] != 0) rf_wait[q]--;
        end
      end
      if (op_kind == K_FLUSH) m_stale[q] = m_list[q].size();
    end
  end

  a_dmq_room :
  assert property (@(posedge clk) disable iff (rst) enq_valid && dmq_init |-> enq_ready)
  else $error("omr_resp_rdt_chk: per-queue job FIFO full");

  a_ring_room :
  assert property (@(posedge clk) disable iff (rst) ring_push |-> ring_s_ready)
  else $error("omr_resp_rdt_chk: run FIFO full at a push");

  // The run FIFO takes one push per cycle: a job dequeued from a queue's FIFO (no ready), a
  // push of D and a put-back job never coincide, or one of them would be lost.
  a_ring_one_push :
  assert property (@(posedge clk) disable iff (rst) $onehot0({deq_push, d_push, rot_push}))
  else
    $error(
        "omr_resp_rdt_chk: two run FIFO pushes in a cycle (deq %0b, D %0b, put-back %0b)",
        deq_push,
        d_push,
        rot_push
    );

  a_tail_decided_at_d :
  assert property (@(posedge clk) disable iff (rst) tnd_valid |-> d_go && dec == D_TAIL)
  else $error("omr_resp_rdt_chk: tail NAK decision outside its D transfer");

  a_tail_not_generator :
  assert property (@(posedge clk) disable iff (rst) m_job_valid |-> !ring_tj)
  else $error("omr_resp_rdt_chk: a tail NAK's job offered to the generator");

  omr_stream_chk #(
      .W  ($bits({m_nak_psn, m_nak_qid, m_nak_hd})),
      .MSG("omr_resp_rdt_chk: refusal withdrawn or changed before taken")
  ) a_nak_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_nak_valid),
      .ready(m_nak_ready),
      .data ({m_nak_psn, m_nak_qid, m_nak_hd})
  );

endmodule

bind omr_resp_rdt omr_resp_rdt_chk #(
    .ENTRIES(ENTRIES),
    .QID_W  (QID_W),
    .NUM_QP (NUM_QP)
) u_omr_resp_rdt_chk (
    .clk         (clk),
    .rst         (rst),
    .d_v_reg     (d_v_reg),
    .d_go        (d_go),
    .dec_ready   (dec_ready),
    .op_kind     (op_kind_reg),
    .op_qid      (op_qid_reg),
    .op_psn      (op_psn_reg),
    .op_npsn     (op_npsn_reg),
    .op_idx      (op_idx_reg),
    .op_dnrf     (op_dnrf_reg),
    .op_tn       (op_tn_reg),
    .op_depth    (op_depth_reg),
    .dec         (dec),
    .dec_idx     (dec_idx),
    .u_rfj       (u_rfj),
    .u_tjob      (u_tjob),
    .tnd_valid   (m_tnd_valid),
    .tnd_send    (m_tnd_send),
    .m_job_valid (m_job_valid),
    .m_job_idx   (m_job_idx),
    .m_job_rf    (m_job_rf),
    .m_job_stale (m_job_stale),
    .ring_tj     (ring_tj),
    .nak_now     (!q_any),
    .q_head      (q_head),
    .q_tail      (q_tail),
    .q_cnt       (q_cnt),
    .q_live      (q_live),
    .q_nj        (q_nj),
    .q_rf        (q_rf),
    .w_hit       (w_hit_reg),
    .w_hit_idx   (w_hit_idx_reg),
    .hit_jc      (hit_jc),
    .q_busy      (q_busy),
    .enq_valid   (d_v_reg && dec_ready && u_job && q_busy && (!u_rfj || rf_s_ready)),
    .enq_ready   (enq_ready),
    .dmq_init    (dmq_init),
    .ring_push   (ring_push),
    .deq_push    (deq_push),
    .d_push      (d_push),
    .rot_push    (s_rot_valid && s_rot_ready),
    .ring_s_ready(ring_s_ready),
    .m_nak_valid (m_nak_valid),
    .m_nak_ready (m_nak_ready),
    .m_nak_psn   (m_nak_psn),
    .m_nak_qid   (m_nak_qid),
    .m_nak_hd    (m_nak_hd)
);
