// omr_sched_drr_chk: bound checker of omr_sched_drr (class queues and deficit round-robin).
// Enqueues always find a slot, a class is dequeued only while it holds queues and its
// response is never empty, the dispatch FIFO is pushed only with room, the credit count stays
// within OMR_SCHED_AHEAD, a dequeue happens only with a positive deficit and unfrozen (or
// stepping), and a class-list bypass only where allowed, never with a dequeue or a list
// response in the same cycle.
module omr_sched_drr_chk (
    input logic       clk,
    input logic       rst,
    input logic       enq_valid,
    input logic       enq_ready,
    input logic       deq_go,
    input logic       cur_has,
    input logic       cur_pos,
    input logic       rsp_valid,
    input logic       rsp_empty,
    input logic       rd_v_reg,
    input logic       out_ready,
    input logic [1:0] fly_reg,
    input logic [7:0] ahead_reg,
    input logic       freeze,
    input logic       step_reg,
    input logic       byp_valid,
    input logic [1:0] byp_cls,
    input logic [3:0] byp_ok
);

  localparam int AHEAD = 8;

  a_enq_room :
  assert property (@(posedge clk) disable iff (rst) enq_valid |-> enq_ready)
  else $error("omr_sched_drr_chk: class queue refused an enqueue");

  a_deq_cond :
  assert property (@(posedge clk) disable iff (rst)
      deq_go |-> cur_has && cur_pos && (!freeze || step_reg))
  else $error("omr_sched_drr_chk: dequeue of an empty, indebted or frozen class");

  a_rsp_full :
  assert property (@(posedge clk) disable iff (rst) rsp_valid |-> !rsp_empty)
  else $error("omr_sched_drr_chk: class queue answered empty");

  a_out_room :
  assert property (@(posedge clk) disable iff (rst) rd_v_reg |-> out_ready)
  else $error("omr_sched_drr_chk: dispatch FIFO pushed while full");

  a_fly :
  assert property (@(posedge clk) disable iff (rst) fly_reg <= 2)
  else $error("omr_sched_drr_chk: %0d dispatches in flight", fly_reg);

  a_ahead :
  assert property (@(posedge clk) disable iff (rst) 32'(ahead_reg) <= AHEAD)
  else $error("omr_sched_drr_chk: %0d dispatches outstanding", ahead_reg);

  a_byp :
  assert property (@(posedge clk) disable iff (rst)
      byp_valid |-> byp_ok[byp_cls] && !deq_go && !rsp_valid)
  else $error("omr_sched_drr_chk: class-list bypass of class %0d not allowed", byp_cls);

endmodule

bind omr_sched_drr omr_sched_drr_chk u_omr_sched_drr_chk (
    .clk      (clk),
    .rst      (rst),
    .enq_valid(enq_valid),
    .enq_ready(enq_ready),
    .deq_go   (deq_go),
    .cur_has  (cur_has),
    .cur_pos  (cur_pos),
    .rsp_valid(rsp_valid),
    .rsp_empty(rsp_empty),
    .rd_v_reg (rd_v_reg),
    .out_ready(out_ready),
    .fly_reg  (fly_reg),
    .ahead_reg(ahead_reg),
    .freeze   (freeze),
    .step_reg (step_reg),
    .byp_valid(byp_valid),
    .byp_cls  (byp_cls),
    .byp_ok   (byp_ok)
);
