// omr_dma_misc_if: reset, configuration, events, gauges and the scatter retirement pointer of
// the DMA engine. rst starts high so that the engine is in reset from time 0.
interface omr_dma_misc_if
  import omr_dma_tb_cfg_pkg::*;
(
    input logic clk
);
  logic                rst = 1'b1;
  logic [        19:0] cfg_weight;
  logic [    EV_W-1:0] ev_pulse;
  logic [RD_OUT_W-1:0] rd_outstanding;
  logic [WR_OUT_W-1:0] wr_outstanding;
  logic [   SEQ_W-1:0] scat_retire;
endinterface
