// omr_dma_wr_if: one write client of the DMA engine (context write-back or completion):
// request and data channels the bench drives, and the completion pulse (no ready).
interface omr_dma_wr_if
  import omr_dma_tb_cfg_pkg::*;
(
    input logic clk
);
  logic              req_valid;
  logic              req_ready;
  logic [ADDR_W-1:0] req_addr;
  logic [ LEN_W-1:0] req_len;
  logic [ TAG_W-1:0] req_tag;
  logic              wd_valid;
  logic              wd_ready;
  logic [DATA_W-1:0] wd_data;
  logic              wd_last;
  logic              cpl_valid;
  logic [ TAG_W-1:0] cpl_tag;
  logic              cpl_err;
endinterface
