// omr_ctx_park_chk: bound checker of omr_ctx_park (per-set parking of the context cache).
// Keeps its own model of the parked requests, one queue per set, from push and pop, and checks
// against it: a head offered to the arbiter is the oldest parked request of its set, and a
// popped head is that request; the U-stage match flag is set whenever an older request of the
// qid is parked (and only then, unless the set overflowed its tracked qids); the busy flag is
// set exactly when the set has parked requests. Protocol: push only with a free slot; pop and
// re-park only for a re-tried head, never both and never with a push; the dequeue of a popped
// head is accepted when issued; a peek never finds an empty queue; the candidate FIFO never
// overflows; a grant only with a request.
module omr_ctx_park_chk #(
    parameter int QID_W = 15,
    parameter int SET_W = 7,
    parameter int ROB_W = 8
) (
    input logic             clk,
    input logic             rst,
    input logic             u_valid,
    input logic [QID_W-1:0] u_qid,
    input logic             u_is_head,
    input logic             match,
    input logic             busy,
    input logic             cur_ovf,
    input logic             push,
    input logic             pop,
    input logic             repark,
    input logic [ROB_W-1:0] in_idx,
    input logic             enq_ready,
    input logic             deq_pend_reg,
    input logic             deq_ready,
    input logic             m_peek_valid,
    input logic             m_peek_empty,
    input logic             cand_push,
    input logic             cf_s_ready,
    input logic             head_req,
    input logic [QID_W-1:0] head_qid,
    input logic [ROB_W-1:0] head_idx,
    input logic             head_grant
);

  localparam int SETS = 1 << SET_W;

  typedef struct packed {
    logic [QID_W-1:0] qid;
    logic [ROB_W-1:0] idx;
  } ent_t;

  ent_t pq[SETS][$];

  function automatic bit qid_parked(input logic [QID_W-1:0] q);
    foreach (pq[q[SET_W-1:0]][i]) begin
      if (pq[q[SET_W-1:0]][i].qid == q) return 1'b1;
    end
    return 1'b0;
  endfunction

  wire [SET_W-1:0] u_set = u_qid[SET_W-1:0];
  wire [SET_W-1:0] h_set = head_qid[SET_W-1:0];

  always @(posedge clk) begin
    if (rst) begin
      foreach (pq[s]) pq[s].delete();
    end else begin
      if (head_grant) begin
        a_head_oldest :
        assert (pq[h_set].size() != 0 && pq[h_set][0].idx == head_idx &&
                pq[h_set][0].qid == head_qid)
        else
          $error(
              "omr_ctx_park_chk: offered head (qid %0d, ROB %0d) is not the oldest of set %0d",
              head_qid,
              head_idx,
              h_set
          );
      end
      if (u_valid && !u_is_head) begin
        a_match_safe :
        assert (!qid_parked(u_qid) || match)
        else $error("omr_ctx_park_chk: qid %0d has a parked request but no match", u_qid);
        a_match_exact :
        assert (cur_ovf || qid_parked(u_qid) || !match)
        else $error("omr_ctx_park_chk: match for qid %0d with none parked", u_qid);
        a_busy :
        assert (busy == (pq[u_set].size() != 0))
        else $error("omr_ctx_park_chk: busy flag of set %0d wrong", u_set);
      end
      if (pop) begin
        a_pop_oldest :
        assert (pq[u_set].size() != 0 && pq[u_set][0].idx == in_idx)
        else
          $error(
              "omr_ctx_park_chk: popped head (ROB %0d) is not the oldest of set %0d", in_idx, u_set
          );
        if (pq[u_set].size() != 0) void'(pq[u_set].pop_front());
      end
      if (push) pq[u_set].push_back('{qid: u_qid, idx: in_idx});
    end
  end

  a_push_slot :
  assert property (@(posedge clk) disable iff (rst) push |-> enq_ready)
  else $error("omr_ctx_park_chk: park without a free queue slot");

  a_head_only :
  assert property (@(posedge clk) disable iff (rst) (pop || repark) |-> u_valid && u_is_head)
  else $error("omr_ctx_park_chk: pop or re-park of a request that is not a parked head");

  a_exclusive :
  assert property (@(posedge clk) disable iff (rst) $onehot0({push, pop, repark}))
  else $error("omr_ctx_park_chk: more than one of push, pop and re-park");

  a_deq_taken :
  assert property (@(posedge clk) disable iff (rst) deq_pend_reg |-> deq_ready)
  else $error("omr_ctx_park_chk: dequeue of a popped head not accepted when issued");

  a_peek_nonempty :
  assert property (@(posedge clk) disable iff (rst) m_peek_valid |-> !m_peek_empty)
  else $error("omr_ctx_park_chk: peek of an empty set queue");

  a_cand_space :
  assert property (@(posedge clk) disable iff (rst) cand_push |-> cf_s_ready)
  else $error("omr_ctx_park_chk: candidate FIFO overflow");

  a_grant_req :
  assert property (@(posedge clk) disable iff (rst) head_grant |-> head_req)
  else $error("omr_ctx_park_chk: head granted without a request");

endmodule

bind omr_ctx_park omr_ctx_park_chk #(
    .QID_W(QID_W),
    .SET_W(SET_W),
    .ROB_W(ROB_W)
) u_omr_ctx_park_chk (
    .clk         (clk),
    .rst         (rst),
    .u_valid     (u_valid),
    .u_qid       (u_qid),
    .u_is_head   (u_is_head),
    .match       (match),
    .busy        (busy),
    .cur_ovf     (cur_ovf),
    .push        (push),
    .pop         (pop),
    .repark      (repark),
    .in_idx      (in_idx),
    .enq_ready   (enq_ready),
    .deq_pend_reg(deq_pend_reg),
    .deq_ready   (deq_ready),
    .m_peek_valid(m_peek_valid),
    .m_peek_empty(m_peek_empty),
    .cand_push   (pk_out && !(pk_direct && head_grant)),
    .cf_s_ready  (cf_s_ready),
    .head_req    (head_req),
    .head_qid    (head_qid),
    .head_idx    (head_idx),
    .head_grant  (head_grant)
);
