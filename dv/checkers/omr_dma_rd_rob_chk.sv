// omr_dma_rd_rob_chk: bound checker of omr_dma_rd_rob.
// Each bank write queue has space for every push (rready is early enough); a ROB beat is
// written only while it is not valid (no overwrite of unread data) and read only while valid;
// the drain's read request is held until rd_go; an R beat arrives only for an ID whose chunk
// list was written and whose burst has not ended; the two banks never write one beat twice.
module omr_dma_rd_rob_chk #(
    parameter int DATA_W     = 512,
    parameter int AXI_RD_OUT = 64,
    parameter int ROB_BYTES  = 16384
) (
    input logic                                      clk,
    input logic                                      rst,
    input logic [                               1:0] push,
    input logic [                               1:0] fq_ready,
    input logic [                               1:0] wr_do,
    input logic [2*$clog2(ROB_BYTES/(DATA_W/8))-1:0] wr_idx,
    input logic [          ROB_BYTES/(DATA_W/8)-1:0] vbits,
    input logic                                      rd_valid,
    input logic [  $clog2(ROB_BYTES/(DATA_W/8))-1:0] rd_idx,
    input logic                                      rd_go,
    input logic                                      r0_valid,
    input logic [            $clog2(AXI_RD_OUT)-1:0] r0_id,
    input logic                                      r0_last,
    input logic                                      idt_wr_valid,
    input logic [            $clog2(AXI_RD_OUT)-1:0] idt_wr_id
);

  localparam int RB_W = $clog2(ROB_BYTES / (DATA_W / 8));

  bit id_live[AXI_RD_OUT];

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int i = 0; i < AXI_RD_OUT; i++) id_live[i] <= 1'b0;
    end else begin
      if (r0_valid && r0_last) id_live[r0_id] <= 1'b0;
      if (idt_wr_valid) id_live[idt_wr_id] <= 1'b1;
    end
  end

  genvar b;
  generate
    for (b = 0; b < 2; b++) begin : g_bank
      a_wq_space :
      assert property (@(posedge clk) disable iff (rst) push[b] |-> fq_ready[b])
      else $error("omr_dma_rd_rob_chk: bank %0d write queue overflow", b);

      a_no_overwrite :
      assert property (@(posedge clk) disable iff (rst) wr_do[b] |-> !vbits[wr_idx[RB_W*b+:RB_W]])
      else $error("omr_dma_rd_rob_chk: ROB beat %0d written while valid", wr_idx[RB_W*b+:RB_W]);
    end
  endgenerate

  a_two_writes :
  assert property (@(posedge clk) disable iff (rst) wr_do == 2'b11 |->
      wr_idx[RB_W-1:0] != wr_idx[2*RB_W-1:RB_W])
  else $error("omr_dma_rd_rob_chk: both banks write one beat");

  a_read_valid :
  assert property (@(posedge clk) disable iff (rst) rd_go |-> vbits[rd_idx])
  else $error("omr_dma_rd_rob_chk: ROB beat %0d read while not valid", rd_idx);

  omr_stream_chk #(
      .W  ($bits(rd_idx)),
      .MSG("omr_dma_rd_rob_chk: ROB read request dropped or changed before rd_go")
  ) a_rd_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(rd_valid),
      .ready(rd_go),
      .data (rd_idx)
  );

  a_r_live :
  assert property (@(posedge clk) disable iff (rst) r0_valid |-> id_live[r0_id])
  else $error("omr_dma_rd_rob_chk: R beat for read ID %0d with no burst in flight", r0_id);

  a_idt_free :
  assert property (@(posedge clk) disable iff (rst) idt_wr_valid |-> !id_live[idt_wr_id])
  else $error("omr_dma_rd_rob_chk: ID table written for a read ID in flight");

endmodule

bind omr_dma_rd_rob omr_dma_rd_rob_chk #(
    .DATA_W    (DATA_W),
    .AXI_RD_OUT(AXI_RD_OUT),
    .ROB_BYTES (ROB_BYTES)
) u_omr_dma_rd_rob_chk (
    .clk         (clk),
    .rst         (rst),
    .push        ({g_bank[1].push, g_bank[0].push}),
    .fq_ready    ({g_bank[1].fq_ready, g_bank[0].fq_ready}),
    .wr_do       (wr_do),
    .wr_idx      ({wr_idx[1], wr_idx[0]}),
    .vbits       (vbits_reg),
    .rd_valid    (rd_valid),
    .rd_idx      (rd_idx),
    .rd_go       (rd_go),
    .r0_valid    (r0_valid_reg),
    .r0_id       (r0_id_reg),
    .r0_last     (r0_last_reg),
    .idt_wr_valid(idt_wr_valid),
    .idt_wr_id   (idt_wr_id)
);
