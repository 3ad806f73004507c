// omr_dma_rd_out_chk: bound checker of omr_dma_rd_out.
// Every merged beat finds space in its stream's FIFO (the drain's credits are sufficient),
// the merged stream index is a real stream, read-client beats are zero past their keep
// range, and every client output channel holds its beat until it is taken.
module omr_dma_rd_out_chk #(
    parameter int DATA_W = 512
) (
    input logic                clk,
    input logic                rst,
    input logic [         4:0] push,
    input logic [         4:0] fq_ready,
    input logic                mg_valid,
    input logic [         2:0] mg_stream,
    input logic [  DATA_W-1:0] mg_data,
    input logic [DATA_W/8-1:0] mg_keep,
    input logic [         4:0] fq_valid,
    input logic [         4:0] fq_pop
);

  localparam int KEEP_W = DATA_W / 8;

  function automatic bit zero_outside(logic [DATA_W-1:0] d, logic [KEEP_W-1:0] k);
    for (int i = 0; i < KEEP_W; i++) if (!k[i] && d[8*i+:8] != 8'h00) return 0;
    return 1;
  endfunction

  genvar s;
  generate
    for (s = 0; s < 5; s++) begin : g_s
      a_space :
      assert property (@(posedge clk) disable iff (rst) push[s] |-> fq_ready[s])
      else $error("omr_dma_rd_out_chk: stream %0d output FIFO overflow", s);
      a_pop :
      assert property (@(posedge clk) disable iff (rst) fq_pop[s] |-> fq_valid[s])
      else $error("omr_dma_rd_out_chk: stream %0d popped while empty", s);
    end
  endgenerate

  a_stream :
  assert property (@(posedge clk) disable iff (rst) mg_valid |-> mg_stream < 5)
  else $error("omr_dma_rd_out_chk: merged beat of stream %0d", mg_stream);

  a_zero :
  assert property (@(posedge clk) disable iff (rst) mg_valid |-> zero_outside(mg_data, mg_keep))
  else $error("omr_dma_rd_out_chk: output beat not zero outside its keep range");

endmodule

bind omr_dma_rd_out omr_dma_rd_out_chk #(
    .DATA_W(DATA_W)
) u_omr_dma_rd_out_chk (
    .clk      (clk),
    .rst      (rst),
    .push     (push),
    .fq_ready (fq_ready),
    .mg_valid (mg_valid),
    .mg_stream(mg_stream),
    .mg_data  (mg_data),
    .mg_keep  (mg_keep),
    .fq_valid (fq_valid),
    .fq_pop   (fq_pop)
);
