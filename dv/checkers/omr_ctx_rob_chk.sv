// omr_ctx_rob_chk: bound checker of omr_ctx_rob (reorder buffer of the context cache).
// An entry is allocated only while both banks offer one, only when free, and freed only when
// allocated (a shadow of the allocated entries); a payload write and a payload read in one
// cycle use different banks (single-port RAMs).
module omr_ctx_rob_chk #(
    parameter int ROB_W = 8
) (
    input logic             clk,
    input logic             rst,
    input logic             alloc_ok,
    input logic             alloc_en,
    input logic             alloc_wr,
    input logic [ROB_W-1:0] alloc_idx,
    input logic             rd_en,
    input logic [ROB_W-1:0] rd_idx,
    input logic             free_en,
    input logic [ROB_W-1:0] free_idx
);

  logic [(1<<ROB_W)-1:0] used;

  always_ff @(posedge clk) begin
    if (rst) begin
      used <= '0;
    end else begin
      if (free_en) used[free_idx] <= 1'b0;
      if (alloc_en) used[alloc_idx] <= 1'b1;
    end
  end

  a_alloc_ok :
  assert property (@(posedge clk) disable iff (rst) alloc_en |-> alloc_ok)
  else $error("omr_ctx_rob_chk: allocation without a free entry in each bank");

  a_alloc_free :
  assert property (@(posedge clk) disable iff (rst)
      alloc_en |-> !used[alloc_idx] || (free_en && free_idx == alloc_idx))
  else $error("omr_ctx_rob_chk: entry %0d allocated twice", alloc_idx);

  a_free_used :
  assert property (@(posedge clk) disable iff (rst) free_en |-> used[free_idx])
  else $error("omr_ctx_rob_chk: entry %0d freed while free", free_idx);

  a_read_used :
  assert property (@(posedge clk) disable iff (rst) rd_en |-> used[rd_idx])
  else $error("omr_ctx_rob_chk: payload read of free entry %0d", rd_idx);

  a_bank_port :
  assert property (@(posedge clk) disable iff (rst)
      alloc_en && alloc_wr && rd_en |-> alloc_idx[ROB_W-1] != rd_idx[ROB_W-1])
  else $error("omr_ctx_rob_chk: payload write and read in one bank in one cycle");

endmodule

bind omr_ctx_rob omr_ctx_rob_chk #(
    .ROB_W(ROB_W)
) u_omr_ctx_rob_chk (
    .clk      (clk),
    .rst      (rst),
    .alloc_ok (alloc_ok),
    .alloc_en (alloc_en),
    .alloc_wr (alloc_wr),
    .alloc_idx(alloc_idx),
    .rd_en    (rd_en),
    .rd_idx   (rd_idx),
    .free_en  (free_en),
    .free_idx (free_idx)
);
