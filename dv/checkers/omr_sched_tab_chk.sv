// omr_sched_tab_chk: bound checker of omr_sched_tab (the scheduler's table pipeline).
// Operations read in phase 0 and write in phase 1 (the single-port RAMs never see two
// accesses in a cycle), the dispatch read only in phase 1, one-hot source grants, no
// operation before the reset sweep ends; a no-tokens report or a wake-up (which may send a
// wake-up arm) taken only while the arm FIFO has room; an invalidation taken only while the
// doorbell FIFO is empty.
module omr_sched_tab_chk (
    input logic       clk,
    input logic       rst,
    input logic       phase_reg,
    input logic       init_reg,
    input logic       p0_go,
    input logic       p1_v_reg,
    input logic       dr_en,
    input logic [6:0] src_gnt,
    input logic       arm_room,
    input logic       rpt_arms,
    input logic       inv_ok
);

  a_p0_phase :
  assert property (@(posedge clk) disable iff (rst) p0_go |-> !phase_reg && !init_reg)
  else $error("omr_sched_tab_chk: operation taken outside phase 0 or during the sweep");

  a_p1_phase :
  assert property (@(posedge clk) disable iff (rst) p1_v_reg |-> phase_reg)
  else $error("omr_sched_tab_chk: write-back outside phase 1");

  a_dr_phase :
  assert property (@(posedge clk) disable iff (rst) dr_en |-> phase_reg && !init_reg)
  else $error("omr_sched_tab_chk: dispatch read outside phase 1");

  a_grant :
  assert property (@(posedge clk) disable iff (rst) p0_go |-> $onehot(src_gnt))
  else $error("omr_sched_tab_chk: source grant not one-hot");

  // Sources 1 (reports) and 5 (wake-ups) of the grant vector.
  a_arm_room :
  assert property (@(posedge clk) disable iff (rst)
      p0_go && (src_gnt[5] || (src_gnt[1] && rpt_arms)) |-> arm_room)
  else $error("omr_sched_tab_chk: an operation that may arm taken without arm FIFO room");

  // Source 6 of the grant vector.
  a_inv_ok :
  assert property (@(posedge clk) disable iff (rst) p0_go && src_gnt[6] |-> inv_ok)
  else $error("omr_sched_tab_chk: invalidation taken with a doorbell in the doorbell FIFO");

endmodule

bind omr_sched_tab omr_sched_tab_chk u_omr_sched_tab_chk (
    .clk      (clk),
    .rst      (rst),
    .phase_reg(phase_reg),
    .init_reg (init_reg),
    .p0_go    (p0_go),
    .p1_v_reg (p1_v_reg),
    .dr_en    (dr_en),
    .src_gnt  (src_gnt),
    .arm_room (arm_room),
    .rpt_arms (rpt_arms),
    .inv_ok   (inv_ok)
);
