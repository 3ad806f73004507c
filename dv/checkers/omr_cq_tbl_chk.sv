// omr_cq_tbl_chk: bound checker of omr_cq_tbl (CQ context table).
// One user of the RAM port per cycle (one-hot select); a CQE write-back two cycles after its
// read; a blind writer never targets the CQ whose write-back is pending; the CQE-write and
// overflow FIFOs never overflow (space reserved at the read); commands only after the sweep.
module omr_cq_tbl_chk #(
    parameter int NUM_CQ = 1024
) (
    input logic                      clk,
    input logic                      rst,
    input logic                      port_wb,
    input logic                      port_sweep,
    input logic                      port_cmd,
    input logic                      port_es,
    input logic                      port_db,
    input logic                      rd_real,
    input logic                      c_v_reg,
    input logic                      w_v_reg,
    input logic [$clog2(NUM_CQ)-1:0] c_cqn_reg,
    input logic [$clog2(NUM_CQ)-1:0] ram_addr,
    input logic                      ram_en,
    input logic                      ram_we,
    input logic                      cw_push,
    input logic                      cw_s_ready,
    input logic                      ov_push,
    input logic                      ov_s_ready,
    input logic                      init_reg
);

  a_port_onehot :
  assert property (@(posedge clk) disable iff (rst) $onehot0(
      {port_wb, port_sweep, port_cmd, port_es, port_db, rd_real}
  ))
  else $error("omr_cq_tbl_chk: two users of the RAM port in one cycle");

  a_wb_timing :
  assert property (@(posedge clk) disable iff (rst) rd_real |=> c_v_reg ##1 w_v_reg)
  else $error("omr_cq_tbl_chk: CQE write-back not two cycles after its read");

  a_blind_hazard :
  assert property (@(posedge clk) disable iff (rst)
      (port_cmd || port_es || port_db) && ram_en && ram_we && c_v_reg |-> ram_addr != c_cqn_reg)
  else $error("omr_cq_tbl_chk: blind write to the CQ whose CQE write-back is pending");

  a_cw_room :
  assert property (@(posedge clk) disable iff (rst) cw_push |-> cw_s_ready)
  else $error("omr_cq_tbl_chk: CQE write lost (FIFO full)");

  a_ov_room :
  assert property (@(posedge clk) disable iff (rst) ov_push |-> ov_s_ready)
  else $error("omr_cq_tbl_chk: overflow event lost (FIFO full)");

  a_after_sweep :
  assert property (@(posedge clk) disable iff (rst)
      (port_cmd || port_es || port_db || rd_real) |-> init_reg)
  else $error("omr_cq_tbl_chk: table access before the reset sweep finished");

endmodule

bind omr_cq_tbl omr_cq_tbl_chk #(
    .NUM_CQ(NUM_CQ)
) u_omr_cq_tbl_chk (
    .clk       (clk),
    .rst       (rst),
    .port_wb   (port_wb),
    .port_sweep(port_sweep),
    .port_cmd  (port_cmd),
    .port_es   (port_es),
    .port_db   (port_db),
    .rd_real   (rd_real),
    .c_v_reg   (c_v_reg),
    .w_v_reg   (w_v_reg),
    .c_cqn_reg (c_cqn_reg),
    .ram_addr  (ram_addr),
    .ram_en    (ram_en),
    .ram_we    (ram_we),
    .cw_push   (cw_push),
    .cw_s_ready(u_cwq.s_ready),
    .ov_push   (ov_push),
    .ov_s_ready(u_ovq.s_ready),
    .init_reg  (init_reg)
);
