// omr_ktu_rq_chk: bound checker of omr_ktu_rq, the walk state of a gather client's request
// queue (QP_ORDER = 1; Key and translation unit chapter, Walking queues). A shadow of the
// entries keeps, per entry, its queue (taken at acceptance) and whether a walk was queued for
// it since its last commit; the answer to the question asked in cycle t must appear in t+2,
// naming the queue asked, and say whether that queue had such an entry in t+1. A walk is
// queued only for an entry that holds a request, and a waiting entry is released only after
// its commit.
module omr_ktu_rq_chk #(
    parameter int QID_W    = 15,
    parameter int DEPTH    = 64,
    parameter int QP_ORDER = 1
) (
    input logic                     clk,
    input logic                     rst,
    input logic                     push,
    input logic [$clog2(DEPTH)-1:0] tail_slot,
    input logic [        QID_W-1:0] s_qid,
    input logic                     s_wk_valid,
    input logic [$clog2(DEPTH)-1:0] s_wk_slot,
    input logic                     s_cm_valid,
    input logic [$clog2(DEPTH)-1:0] s_cm_slot,
    input logic                     s_pop,
    input logic [$clog2(DEPTH)-1:0] s_pop_slot,
    input logic [        QID_W-1:0] s_wq_qid,
    input logic                     m_wq_walk,
    input logic [        QID_W-1:0] m_wq_qid
);

  if (QP_ORDER == 1) begin : g_walk
    logic [DEPTH-1:0] held;
    logic [DEPTH-1:0] waits;
    logic [QID_W-1:0] qid_of[DEPTH];
    logic [QID_W-1:0] ask_1;
    logic [QID_W-1:0] ask_2;
    logic             exp_2;
    logic             v_1;
    logic             v_2;

    // The expected answer for the queue asked one cycle ago, from the shadow of this cycle.
    function automatic logic walking(logic [QID_W-1:0] q);
      for (int e = 0; e < DEPTH; e++) if (held[e] && waits[e] && qid_of[e] == q) return 1'b1;
      return 1'b0;
    endfunction

    always_ff @(posedge clk) begin
      if (rst) begin
        held  <= '0;
        waits <= '0;
        v_1   <= 1'b0;
        v_2   <= 1'b0;
      end else begin
        if (s_pop) begin
          held[s_pop_slot]  <= 1'b0;
          waits[s_pop_slot] <= 1'b0;
        end
        if (s_cm_valid) waits[s_cm_slot] <= 1'b0;
        if (s_wk_valid) waits[s_wk_slot] <= 1'b1;
        if (push) begin
          held[tail_slot]   <= 1'b1;
          waits[tail_slot]  <= 1'b0;
          qid_of[tail_slot] <= s_qid;
        end
        ask_1 <= s_wq_qid;
        v_1   <= 1'b1;
        ask_2 <= ask_1;
        exp_2 <= walking(ask_1);
        v_2   <= v_1;
      end
    end

    a_wq_qid :
    assert property (@(posedge clk) disable iff (rst) v_2 |-> m_wq_qid == ask_2)
    else $error("omr_ktu_rq_chk: walk answer for queue %0d, asked %0d", m_wq_qid, ask_2);

    a_wq_walk :
    assert property (@(posedge clk) disable iff (rst) v_2 |-> m_wq_walk == exp_2)
    else
      $error(
          "omr_ktu_rq_chk: queue %0d reported %0s a walk, expected %0s",
          ask_2,
          m_wq_walk ? "waiting for" : "not waiting for",
          exp_2 ? "waiting" : "not waiting"
      );

    a_wk_held :
    assert property (@(posedge clk) disable iff (rst) s_wk_valid |-> held[s_wk_slot])
    else $error("omr_ktu_rq_chk: walk queued for entry %0d, which holds no request", s_wk_slot);

    a_wk_one :
    assert property (@(posedge clk) disable iff (rst)
        s_wk_valid && s_cm_valid |-> s_wk_slot != s_cm_slot)
    else $error("omr_ktu_rq_chk: entry %0d walks and commits in one cycle", s_wk_slot);

    a_pop_waits :
    assert property (@(posedge clk) disable iff (rst) s_pop |-> !waits[s_pop_slot])
    else $error("omr_ktu_rq_chk: entry %0d released while its walk is outstanding", s_pop_slot);
  end

endmodule

bind omr_ktu_rq omr_ktu_rq_chk #(
    .QID_W   (QID_W),
    .DEPTH   (DEPTH),
    .QP_ORDER(QP_ORDER)
) u_omr_ktu_rq_chk (
    .clk       (clk),
    .rst       (rst),
    .push      (push),
    .tail_slot (tail_slot),
    .s_qid     (s_qid),
    .s_wk_valid(s_wk_valid),
    .s_wk_slot (s_wk_slot),
    .s_cm_valid(s_cm_valid),
    .s_cm_slot (s_cm_slot),
    .s_pop     (s_pop),
    .s_pop_slot(s_pop_slot),
    .s_wq_qid  (s_wq_qid),
    .m_wq_walk (m_wq_walk),
    .m_wq_qid  (m_wq_qid)
);
