// omr_resp_rdt_chk: bound checker of omr_resp_rdt (responder read-request table).
// One entry per PSN range: the entries of an operation's queue that contain its PSN, the
// queue's oldest and its newest are each at most one; operations do not overlap (one of L, D,
// U at a time); an allocation takes an entry that is not valid; an entry is refilled
// (recycled or reused) only with no job outstanding; a replay never makes an entry's job count
// exceed two and a done report never finds it at zero; a job for a busy queue never waits for
// a dmq slot and the run FIFO never refuses a push (both bounds by construction); at most one
// of its three sources (a dequeued job, a U push, a put-back job) pushes in a cycle; refusals
// hold their payload until taken; a done report is taken only with a job outstanding. Refusal
// order: a refusal NAK goes straight out only for a queue with no entry, and is withheld only
// for a queue with one; a queue has at most one deferred refusal, and its job is done only
// after every job the queue had outstanding when it was deferred.
module omr_resp_rdt_chk #(
    parameter integer ENTRIES = 256,
    parameter integer QID_W   = 15
) (
    input logic               clk,
    input logic               rst,
    input logic               l_v_reg,
    input logic               d_v_reg,
    input logic               u_v_reg,
    input logic [ENTRIES-1:0] l_hit,
    input logic [ENTRIES-1:0] l_old,
    input logic [ENTRIES-1:0] l_lst,
    input logic               u_go,
    input logic [        2:0] u_dec_reg,
    input logic               u_e_v,
    input logic [        1:0] u_e_jc,
    input logic               u_e_rf,
    input logic               op_dnrf_reg,
    input logic               u_rfj,
    input logic [ENTRIES-1:0] e_v_reg,
    input logic [  QID_W-1:0] e_qid_reg   [ENTRIES],
    input logic [ENTRIES-1:0] e_rf_reg,
    input logic [        1:0] e_jc_reg    [ENTRIES],
    input logic [  QID_W-1:0] u_qid,
    input logic               m_nak_hd,
    input logic               u_job,
    input logic               u_busy_reg,
    input logic               dmq_init,
    input logic               enq_ready,
    input logic               ring_push,
    input logic               deq_push,
    input logic               u_push,
    input logic               rot_push,
    input logic               ring_s_ready,
    input logic               m_nak_valid,
    input logic               m_nak_ready,
    input logic [       23:0] m_nak_psn,
    input logic [       14:0] m_nak_qid
);

  localparam logic [2:0] D_ALLOC = 3'd0;
  localparam logic [2:0] D_RECYCLE = 3'd1;
  localparam logic [2:0] D_REUSE = 3'd2;
  localparam logic [2:0] D_REPLAY = 3'd3;
  localparam logic [2:0] D_DONE = 3'd6;

  a_one_range :
  assert property (@(posedge clk) disable iff (rst) l_v_reg |-> $onehot0(l_hit))
  else $error("omr_resp_rdt_chk: a PSN falls in two entries of one queue");

  a_one_oldest :
  assert property (@(posedge clk) disable iff (rst) l_v_reg |-> $onehot0(l_old))
  else $error("omr_resp_rdt_chk: two entries of one queue have rank 0");

  a_one_newest :
  assert property (@(posedge clk) disable iff (rst) l_v_reg |-> $onehot0(l_lst))
  else $error("omr_resp_rdt_chk: two newest entries in one queue");

  a_one_op :
  assert property (@(posedge clk) disable iff (rst) $onehot0({l_v_reg, d_v_reg, u_v_reg}))
  else $error("omr_resp_rdt_chk: two operations overlap");

  a_alloc_free :
  assert property (@(posedge clk) disable iff (rst) u_go && u_dec_reg == D_ALLOC |-> !u_e_v)
  else $error("omr_resp_rdt_chk: allocation of a valid entry");

  a_refill_idle :
  assert property (@(posedge clk) disable iff (rst)
      u_go && (u_dec_reg == D_RECYCLE || u_dec_reg == D_REUSE) |->
      u_e_v && u_e_jc == 2'd0 && !u_e_rf)
  else $error("omr_resp_rdt_chk: entry refilled with a job outstanding");

  a_replay_bound :
  assert property (@(posedge clk) disable iff (rst)
      u_go && u_dec_reg == D_REPLAY |-> u_e_v && u_e_jc < 2'd2)
  else $error("omr_resp_rdt_chk: replay beyond two jobs per entry");

  a_done_count :
  assert property (@(posedge clk) disable iff (rst)
      u_go && u_dec_reg == D_DONE |-> u_e_v && (op_dnrf_reg ? u_e_rf : u_e_jc != 2'd0))
  else $error("omr_resp_rdt_chk: job done for an entry without a job");

  a_dmq_room :
  assert property (@(posedge clk) disable iff (rst)
      u_v_reg && u_job && u_busy_reg && dmq_init |-> enq_ready)
  else $error("omr_resp_rdt_chk: per-queue job FIFO full");

  a_ring_room :
  assert property (@(posedge clk) disable iff (rst) ring_push |-> ring_s_ready)
  else $error("omr_resp_rdt_chk: run FIFO full at a push");

  // The run FIFO takes one push per cycle: a job dequeued from a queue's FIFO (no ready), a U
  // push and a put-back job never coincide, or one of them would be lost.
  a_ring_one_push :
  assert property (@(posedge clk) disable iff (rst) $onehot0({deq_push, u_push, rot_push}))
  else
    $error(
        "omr_resp_rdt_chk: two run FIFO pushes in a cycle (deq %0b, U %0b, put-back %0b)",
        deq_push,
        u_push,
        rot_push
    );

  // Per-queue order of the responder's answers: a refusal NAK goes straight to the ACK class
  // only for a queue that holds no entry, i.e. that never had a read response issued (entries
  // are never returned to other queues); a refusal of a queue that holds an entry is a job
  // behind the queue's earlier jobs, one per queue at a time.
  logic [ENTRIES-1:0] nak_q_ent;
  logic [ENTRIES-1:0] nak_q_rf;
  always_comb begin
    for (int k = 0; k < ENTRIES; k++) begin
      nak_q_ent[k] = e_v_reg[k] && (e_qid_reg[k] == QID_W'(m_nak_qid));
      nak_q_rf[k]  = nak_q_ent[k] && e_rf_reg[k];
    end
  end

  // A deferred refusal's job follows every job its queue had outstanding when it was
  // deferred: the queue's done reports after the deferral, up to its own, number at least the
  // jobs counted then (jobs of a queue are served in order; a NAK the generator sends for the
  // job precedes its done report, and each earlier job's done report follows its last
  // response descriptor).
  int unsigned rf_wait                             [int unsigned];
  int unsigned q_jobs;
  wire         dn_go = u_go && u_dec_reg == D_DONE;

  always @(posedge clk) begin
    if (rst) begin
      rf_wait.delete();
    end else begin
      if (u_go && u_rfj) begin
        q_jobs = 0;
        for (int k = 0; k < ENTRIES; k++) begin
          if (nak_q_ent[k]) q_jobs += int'(e_jc_reg[k]);
        end
        rf_wait[int'(m_nak_qid)] = q_jobs;
      end
      if (dn_go && rf_wait.exists(int'(u_qid))) begin
        if (op_dnrf_reg) begin
          a_rf_after_jobs :
          assert (rf_wait[int'(u_qid)] == 0)
          else
            $error(
                "omr_resp_rdt_chk: deferred refusal of queue %0d done with %0d earlier jobs open",
                u_qid,
                rf_wait[int'(u_qid)]
            );
          rf_wait.delete(int'(u_qid));
        end else if (rf_wait[int'(u_qid)] != 0) begin
          rf_wait[int'(u_qid)] = rf_wait[int'(u_qid)] - 1;
        end
      end
    end
  end

  a_nak_order :
  assert property (@(posedge clk) disable iff (rst) m_nak_valid && m_nak_hd |-> nak_q_ent == '0)
  else
    $error("omr_resp_rdt_chk: refusal NAK of queue %0d sent ahead of its table entries", m_nak_qid);

  a_rf_one :
  assert property (@(posedge clk) disable iff (rst) u_go && u_rfj |-> nak_q_rf == '0)
  else $error("omr_resp_rdt_chk: second deferred refusal for queue %0d", m_nak_qid);

  a_rf_held :
  assert property (@(posedge clk) disable iff (rst) m_nak_valid && !m_nak_hd |-> nak_q_ent != '0)
  else $error("omr_resp_rdt_chk: refusal NAK withheld for queue %0d with no entry", m_nak_qid);

  a_nak_hold :
  assert property (@(posedge clk) disable iff (rst) m_nak_valid && !m_nak_ready |=>
      m_nak_valid && $stable(
      {m_nak_psn, m_nak_qid}
  ))
  else $error("omr_resp_rdt_chk: refusal withdrawn or changed before taken");

endmodule

bind omr_resp_rdt omr_resp_rdt_chk #(
    .ENTRIES(ENTRIES),
    .QID_W  (QID_W)
) u_omr_resp_rdt_chk (
    .clk         (clk),
    .rst         (rst),
    .l_v_reg     (l_v_reg),
    .d_v_reg     (d_v_reg),
    .u_v_reg     (u_v_reg),
    .l_hit       (l_hit),
    .l_old       (l_old),
    .l_lst       (l_qm & e_last_reg),
    .u_go        (u_go),
    .u_dec_reg   (u_dec_reg),
    .u_e_v       (e_v_reg[u_idx_reg]),
    .u_e_jc      (e_jc_reg[u_idx_reg]),
    .u_e_rf      (e_rf_reg[u_idx_reg]),
    .op_dnrf_reg (op_dnrf_reg),
    .u_rfj       (u_rfj),
    .e_v_reg     (e_v_reg),
    .e_qid_reg   (e_qid_reg),
    .e_rf_reg    (e_rf_reg),
    .e_jc_reg    (e_jc_reg),
    .u_qid       (op_qid_reg),
    .m_nak_hd    (m_nak_hd),
    .u_job       (u_job),
    .u_busy_reg  (u_busy_reg),
    .dmq_init    (dmq_init),
    .enq_ready   (enq_ready),
    .ring_push   (ring_push),
    .deq_push    (deq_push),
    .u_push      (u_push),
    .rot_push    (s_rot_valid && s_rot_ready),
    .ring_s_ready(ring_s_ready),
    .m_nak_valid (m_nak_valid),
    .m_nak_ready (m_nak_ready),
    .m_nak_psn   (m_nak_psn),
    .m_nak_qid   (15'(m_nak_qid))
);
