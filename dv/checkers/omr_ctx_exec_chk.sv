`include "omr_defs.vh"
// omr_ctx_exec_chk: bound checker of omr_ctx_exec (execute stage of the context cache).
// One source per cycle (hit FIFO or drain FIFO, one-hot select); a data array bank takes at
// most one write per cycle (E2 write or fin write); no read of the fin line while its fin write
// is pending; the line E2 uses for a read operation equals a shadow copy of the data array kept
// from the write ports (so a missing forward of a same-cycle write is caught); no push into a
// full hit FIFO, write-back buffer or miss FIFO; the line register is never loaded while a
// drained WRITE updates it; a fin write is requested only when none is pending and completes
// within two cycles.
module omr_ctx_exec_chk #(
    parameter int SET_W  = 7,
    parameter int WAY_W  = 2,
    parameter int WBQ_D  = 2,
    parameter int MF_D   = 4,
    parameter int LINE_W = 1024
) (
    input logic                       clk,
    input logic                       rst,
    input logic                       sel_h,
    input logic                       sel_d,
    input logic                       h_rd,
    input logic [          SET_W-1:0] h_set,
    input logic [          WAY_W-1:0] h_way,
    input logic                       e2_valid_reg,
    input logic                       e2_drn_reg,
    input logic                       e2_rd,
    input logic                       e2_wr,
    input logic [          SET_W-1:0] e2_set,
    input logic [          WAY_W-1:0] e2_way,
    input logic [         LINE_W-1:0] old_line,
    input logic [         LINE_W-1:0] new_line,
    input logic [         LINE_W-1:0] drn_line,
    input logic                       fin_go,
    input logic                       fin_pend_reg,
    input logic [          SET_W-1:0] fin_set_reg,
    input logic [          WAY_W-1:0] fin_way_reg,
    input logic                       fin_req,
    input logic                       hq_push,
    input logic                       hq_s_ready,
    input logic                       wbq_push,
    input logic [$clog2(WBQ_D+1)-1:0] wbq_count,
    input logic                       mf_push,
    input logic [ $clog2(MF_D+1)-1:0] mf_count,
    input logic                       drn_load,
    input logic                       drn_wr
);

  localparam int LINES = (1 << SET_W) << WAY_W;

  logic rd_now;
  assign rd_now = sel_h && h_rd;

  // Shadow copy of the data array, written from the two write sources in the cycle the bank
  // is written; a line read before any write is not compared.
  bit [LINE_W-1:0] shadow[LINES];
  bit              known [LINES];
  always_ff @(posedge clk) begin
    if (e2_wr) begin
      shadow[{e2_set, e2_way}] <= new_line;
      known[{e2_set, e2_way}]  <= 1'b1;
    end
    if (fin_go) begin
      shadow[{fin_set_reg, fin_way_reg}] <= drn_line;
      known[{fin_set_reg, fin_way_reg}]  <= 1'b1;
    end
  end

  a_one_source :
  assert property (@(posedge clk) disable iff (rst) !(sel_h && sel_d))
  else $error("omr_ctx_exec_chk: hit and drain FIFO both selected");

  a_bank_wr_fin :
  assert property (@(posedge clk) disable iff (rst) !(e2_wr && fin_go && e2_way == fin_way_reg))
  else $error("omr_ctx_exec_chk: E2 write and fin write in one bank");

  a_rd_fin_line :
  assert property (@(posedge clk) disable iff (rst)
      !(rd_now && fin_pend_reg && h_way == fin_way_reg && h_set == fin_set_reg))
  else $error("omr_ctx_exec_chk: E1 read of the fin line before its fin write");

  a_rd_data :
  assert property (@(posedge clk) disable iff (rst)
      e2_valid_reg && !e2_drn_reg && e2_rd && known[{e2_set, e2_way}] |->
      old_line == shadow[{e2_set, e2_way}])
  else
    $error(
        "omr_ctx_exec_chk: E2 line of set %0d way %0d differs from the last write", e2_set, e2_way
    );

  a_hq_space :
  assert property (@(posedge clk) disable iff (rst) hq_push |-> hq_s_ready)
  else $error("omr_ctx_exec_chk: hit FIFO overflow (reservation broken)");

  a_wbq_space :
  assert property (@(posedge clk) disable iff (rst) wbq_push |-> 32'(wbq_count) < WBQ_D)
  else $error("omr_ctx_exec_chk: write-back buffer overflow");

  a_mf_space :
  assert property (@(posedge clk) disable iff (rst) mf_push |-> 32'(mf_count) < MF_D)
  else $error("omr_ctx_exec_chk: miss FIFO overflow");

  a_load_wr :
  assert property (@(posedge clk) disable iff (rst) !(drn_load && drn_wr))
  else $error("omr_ctx_exec_chk: line register loaded during a drained WRITE");

  a_fin_req :
  assert property (@(posedge clk) disable iff (rst) fin_req |-> !fin_pend_reg)
  else $error("omr_ctx_exec_chk: fin write requested while one is pending");

  a_fin_bound :
  assert property (@(posedge clk) disable iff (rst) fin_pend_reg && !fin_go |=> fin_go)
  else $error("omr_ctx_exec_chk: fin write waited more than one cycle");

  // The forwarding case and the write-port conflict must both occur in the tests.
  c_fwd :
  cover property (@(posedge clk) disable iff (rst) rd_now && e2_wr && h_way == e2_way &&
      h_set == e2_set);
  c_fin_wait :
  cover property (@(posedge clk) disable iff (rst) fin_pend_reg && !fin_go);

endmodule

bind omr_ctx_exec omr_ctx_exec_chk #(
    .SET_W (SET_W),
    .WAY_W (WAY_W),
    .WBQ_D (WBQ_D),
    .MF_D  (MF_D),
    .LINE_W(`OMR_CTX_LINE_W)
) u_omr_ctx_exec_chk (
    .clk         (clk),
    .rst         (rst),
    .sel_h       (sel_h),
    .sel_d       (sel_d),
    .h_rd        (h_rd),
    .h_set       (h_set),
    .h_way       (h_way),
    .e2_valid_reg(e2_valid_reg),
    .e2_drn_reg  (e2_drn_reg),
    .e2_rd       (e2_op_reg[F_RD]),
    .e2_wr       (e2_wr),
    .e2_set      (e2_set),
    .e2_way      (e2_way),
    .old_line    (old_line),
    .new_line    (new_line),
    .drn_line    (drn_line),
    .fin_go      (fin_go),
    .fin_pend_reg(fin_pend_reg),
    .fin_set_reg (fin_set_reg),
    .fin_way_reg (fin_way_reg),
    .fin_req     (fin_req),
    .hq_push     (hq_push),
    .hq_s_ready  (hq_s_ready),
    .wbq_push    (wbq_push),
    .wbq_count   (wbq_count),
    .mf_push     (mf_push),
    .mf_count    (mf_count),
    .drn_load    (drn_load),
    .drn_wr      (drn_wr)
);
