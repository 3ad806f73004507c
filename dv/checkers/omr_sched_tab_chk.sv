// omr_sched_tab_chk: bound checker of omr_sched_tab (the scheduler's table pipeline).
// Operations read in phase 0 and write in phase 1 (the single-port RAMs never see two
// accesses in a cycle), the dispatch read only in phase 1, one-hot source grants, no
// operation before the reset sweep ends; a no-tokens report or a wake-up (which may send a
// wake-up arm) taken only while the arm FIFO has room; an invalidation taken only while the
// doorbell FIFO is empty; a progress kick (Table operations, kick) enqueues only a queue
// parked on its window (enabled, parked, not on tokens, no error mark) and is dropped for an
// idle queue; a report without work, a window-full or an error reason re-enqueues its queue
// only with the kick bit of a rewind or error kick, never with the progress kick bit alone.
module omr_sched_tab_chk #(
    parameter int ST_W = 27
) (
    input logic            clk,
    input logic            rst,
    input logic            phase_reg,
    input logic            init_reg,
    input logic            p0_go,
    input logic            p1_v_reg,
    input logic            dr_en,
    input logic [     6:0] src_gnt,
    input logic            arm_room,
    input logic            rpt_arms,
    input logic            inv_ok,
    input logic            is_pkick,
    input logic            is_rpt,
    input logic            enq,
    input logic            work,
    input logic            hold,
    input logic [ST_W-1:0] st_rd
);

  // State word bits of the Doorbell scheduler chapter's state RAM (omr_sched_tab).
  localparam int S_ACT = 0;
  localparam int S_PARK = 1;
  localparam int S_KICK = 2;
  localparam int S_EN = 3;
  localparam int S_PERR = 6;
  localparam int S_TOK = 7;

  a_pkick_wake :
  assert property (@(posedge clk) disable iff (rst)
      is_pkick && enq |-> st_rd[S_EN] && st_rd[S_ACT] && st_rd[S_PARK] && !st_rd[S_TOK] &&
      !st_rd[S_PERR])
  else $error("omr_sched_tab_chk: a progress kick enqueued a queue not parked on its window");

  a_pkick_idle :
  assert property (@(posedge clk) disable iff (rst) is_pkick && !st_rd[S_ACT] |-> !enq)
  else $error("omr_sched_tab_chk: a progress kick enqueued an idle queue");

  a_rpt_nowork :
  assert property (@(posedge clk) disable iff (rst)
      is_rpt && enq && !work && !hold |-> st_rd[S_KICK])
  else $error("omr_sched_tab_chk: a report without work re-enqueued without a serving kick");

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

bind omr_sched_tab omr_sched_tab_chk #(
    .ST_W(ST_W)
) u_omr_sched_tab_chk (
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
    .inv_ok   (inv_ok),
    .is_pkick (is_pkick),
    .is_rpt   (is_rpt),
    .enq      (enq),
    .work     (work),
    .hold     (hold),
    .st_rd    (st_rd)
);
