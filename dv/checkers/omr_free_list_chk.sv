// omr_free_list_chk: bound checker of omr_free_list.
// Allocation channel rules, no allocation of an index already allocated, no free of an index
// that is free (or before init_done), indices below DEPTH, free_count equal to the indices not
// allocated once the sweep is done, and the internal FIFO never refusing a free.
module omr_free_list_chk #(
    parameter int DEPTH = 64
) (
    input logic                       clk,
    input logic                       rst,
    input logic                       alloc_valid,
    input logic                       alloc_ready,
    input logic [  $clog2(DEPTH)-1:0] alloc_idx,
    input logic                       free_valid,
    input logic [  $clog2(DEPTH)-1:0] free_idx,
    input logic [$clog2(DEPTH+1)-1:0] free_count,
    input logic                       init_done,
    input logic                       fifo_s_valid,
    input logic                       fifo_s_ready
);

  bit          allocated [DEPTH];
  int unsigned alloc_cnt;
  logic        do_alloc;

  assign do_alloc = alloc_valid && alloc_ready;

  logic alloc_wait;
  logic count_ok;
  assign alloc_wait = alloc_valid && !alloc_ready;
  assign count_ok   = (32'(free_count) == DEPTH - alloc_cnt);

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int i = 0; i < DEPTH; i++) begin
        allocated[i] <= 1'b0;
      end
      alloc_cnt <= 0;
    end else begin
      if (free_valid && 32'(free_idx) < DEPTH) begin
        allocated[free_idx] <= 1'b0;
      end
      if (do_alloc) begin
        allocated[alloc_idx] <= 1'b1;
      end
      alloc_cnt <= alloc_cnt + (do_alloc ? 1 : 0) - (free_valid ? 1 : 0);
    end
  end

  a_alloc_hold :
  assert property (@(posedge clk) disable iff (rst) alloc_wait |=> alloc_valid && $stable(
      alloc_idx
  ))
  else $error("omr_free_list_chk: alloc_valid dropped or alloc_idx changed before alloc_ready");

  a_alloc_range :
  assert property (@(posedge clk) disable iff (rst) alloc_valid |-> 32'(alloc_idx) < DEPTH)
  else $error("omr_free_list_chk: allocated index %0d beyond DEPTH", alloc_idx);

  a_alloc_free :
  assert property (@(posedge clk) disable iff (rst) alloc_valid |-> !allocated[alloc_idx])
  else $error("omr_free_list_chk: index %0d offered while allocated", alloc_idx);

  a_free_range :
  assert property (@(posedge clk) disable iff (rst) free_valid |-> 32'(free_idx) < DEPTH)
  else $error("omr_free_list_chk: freed index %0d beyond DEPTH", free_idx);

  a_free_allocated :
  assert property (@(posedge clk) disable iff (rst) free_valid |-> init_done && allocated[free_idx])
  else $error("omr_free_list_chk: free of index %0d, which is free", free_idx);

  a_count :
  assert property (@(posedge clk) disable iff (rst) init_done |-> count_ok)
  else $error("omr_free_list_chk: free_count %0d, expected %0d", free_count, DEPTH - alloc_cnt);

  a_alloc_after_init :
  assert property (@(posedge clk) disable iff (rst) alloc_valid |-> init_done)
  else $error("omr_free_list_chk: allocation offered before the reset sweep finished");

  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (rst) fifo_s_valid |-> fifo_s_ready)
  else $error("omr_free_list_chk: internal FIFO refused an index");

endmodule

bind omr_free_list omr_free_list_chk #(
    .DEPTH(DEPTH)
) u_omr_free_list_chk (
    .clk         (clk),
    .rst         (rst),
    .alloc_valid (alloc_valid),
    .alloc_ready (alloc_ready),
    .alloc_idx   (alloc_idx),
    .free_valid  (free_valid),
    .free_idx    (free_idx),
    .free_count  (free_count),
    .init_done   (init_done),
    .fifo_s_valid(fifo_s_valid),
    .fifo_s_ready(fifo_s_ready)
);
