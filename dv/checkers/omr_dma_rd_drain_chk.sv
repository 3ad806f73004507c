// omr_dma_rd_drain_chk: bound checker of omr_dma_rd_drain.
// Every stream queue push finds space; the slot grant is one-hot and only to a candidate;
// S1 holds while its ROB read waits; a slot that emits an output beat has taken a credit (the
// credit counters' own checkers check the amounts); keep bounds within the beat; a flush
// slot always emits; a chunk is released only by a slot that reads the ROB.
module omr_dma_rd_drain_chk #(
    parameter int DATA_W = 512
) (
    input logic                      clk,
    input logic                      rst,
    input logic [               4:0] q_push,
    input logic [               4:0] q_ready,
    input logic [               4:0] cand,
    input logic [               4:0] grant,
    input logic                      s1_valid,
    input logic                      s1_ramrd,
    input logic                      s1_chfree,
    input logic                      rd_go,
    input logic                      p_valid,
    input logic                      p_emit,
    input logic                      p_flush,
    input logic [$clog2(DATA_W/8):0] p_hi
);

  localparam int KEEP_W = DATA_W / 8;

  genvar s;
  generate
    for (s = 0; s < 5; s++) begin : g_q
      a_q_space :
      assert property (@(posedge clk) disable iff (rst) q_push[s] |-> q_ready[s])
      else $error("omr_dma_rd_drain_chk: stream %0d queue overflow", s);
    end
  endgenerate

  a_grant :
  assert property (@(posedge clk) disable iff (rst) $onehot0(grant) && (grant & ~cand) == '0)
  else $error("omr_dma_rd_drain_chk: slot grant not one-hot or to a non-candidate");

  a_s1_hold :
  assert property (@(posedge clk) disable iff (rst) s1_valid && s1_ramrd && !rd_go |=>
      s1_valid && s1_ramrd)
  else $error("omr_dma_rd_drain_chk: S1 dropped while its ROB read waits");

  a_s1_no_grant :
  assert property (@(posedge clk) disable iff (rst) s1_valid && s1_ramrd && !rd_go |-> grant == '0)
  else $error("omr_dma_rd_drain_chk: slot granted while S1 is held");

  a_chfree :
  assert property (@(posedge clk) disable iff (rst) s1_valid && s1_chfree |-> s1_ramrd)
  else $error("omr_dma_rd_drain_chk: chunk release by a slot without a ROB read");

  a_hi :
  assert property (@(posedge clk) disable iff (rst) p_valid && p_emit |-> int'(p_hi) >= 1 &&
      int'(p_hi) <= KEEP_W)
  else $error("omr_dma_rd_drain_chk: keep bound %0d out of range", p_hi);

  a_flush :
  assert property (@(posedge clk) disable iff (rst) p_valid && p_flush |-> p_emit)
  else $error("omr_dma_rd_drain_chk: flush slot without an output beat");

endmodule

bind omr_dma_rd_drain omr_dma_rd_drain_chk #(
    .DATA_W(DATA_W)
) u_omr_dma_rd_drain_chk (
    .clk(clk),
    .rst(rst),
    .q_push   ({5{q_push_valid}} & {q_push_stream == 3'd4, q_push_stream == 3'd3,
                q_push_stream == 3'd2, q_push_stream == 3'd1, q_push_stream == 3'd0}),
    .q_ready({
      g_stream[4].q_ready,
      g_stream[3].q_ready,
      g_stream[2].q_ready,
      g_stream[1].q_ready,
      g_stream[0].q_ready
    }),
    .cand(cand),
    .grant(grant),
    .s1_valid(s1_valid_reg),
    .s1_ramrd(s1_ramrd_reg),
    .s1_chfree(s1_chfree_reg),
    .rd_go(rd_go),
    .p_valid(p_valid),
    .p_emit(p_emit),
    .p_flush(p_flush),
    .p_hi(p_hi)
);
