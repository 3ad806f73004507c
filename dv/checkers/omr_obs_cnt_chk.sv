// omr_obs_cnt_chk: bound checker of omr_obs_cnt (the event counters in RAM). A snapshot and a
// snapshot read are issued only while no snapshot sweep runs, and never in one cycle; a sweep
// that writes snapshots lasts its WORDS visits, one per cycle; a select write is issued only
// while none waits, and takes effect within WORDS + 1 cycles.
module omr_obs_cnt_chk #(
    parameter integer NCNT  = 64,
    parameter integer BANKS = 2
) (
    input logic clk,
    input logic rst,
    input logic snapshot,
    input logic rd_en,
    input logic busy,
    input logic mode_reg,
    input logic sel_wr,
    input logic sel_done,
    input logic pend_reg
);

  localparam integer WORDS = NCNT / BANKS;

  a_snapshot_idle :
  assert property (@(posedge clk) disable iff (rst) snapshot |-> !busy)
  else $error("omr_obs_cnt_chk: snapshot during a snapshot sweep");

  a_read_idle :
  assert property (@(posedge clk) disable iff (rst) rd_en |-> !busy && !snapshot)
  else $error("omr_obs_cnt_chk: snapshot read during a snapshot sweep or with a snapshot");

  a_sweep_length :
  assert property (@(posedge clk) disable iff (rst) $rose(
      mode_reg
  ) |-> mode_reg [* WORDS] ##1
                   !mode_reg)
  else $error("omr_obs_cnt_chk: a snapshot sweep did not last WORDS visits");

  a_sel_one :
  assert property (@(posedge clk) disable iff (rst) sel_wr |-> !pend_reg)
  else $error("omr_obs_cnt_chk: select write while another one waits");

  a_sel_done :
  assert property (@(posedge clk) disable iff (rst) sel_wr |-> ##[1:WORDS+1] sel_done)
  else $error("omr_obs_cnt_chk: select write not done within WORDS + 1 cycles");

endmodule

bind omr_obs_cnt omr_obs_cnt_chk #(
    .NCNT (NCNT),
    .BANKS(BANKS)
) u_omr_obs_cnt_chk (
    .clk     (clk),
    .rst     (rst),
    .snapshot(snapshot),
    .rd_en   (rd_en),
    .busy    (busy),
    .mode_reg(mode_reg),
    .sel_wr  (sel_wr),
    .sel_done(sel_done),
    .pend_reg(pend_reg)
);
