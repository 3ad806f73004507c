// omr_dma_rd_if: one read client of the DMA engine (descriptor, context cache or key unit):
// the request channel the bench drives and the response channel it takes, with its ready.
interface omr_dma_rd_if
  import omr_dma_tb_cfg_pkg::*;
(
    input logic clk
);
  logic              req_valid;
  logic              req_ready;
  logic [ADDR_W-1:0] req_addr;
  logic [ LEN_W-1:0] req_len;
  logic [ TAG_W-1:0] req_tag;
  logic              rsp_valid;
  logic              rsp_ready;
  logic [DATA_W-1:0] rsp_data;
  logic [ TAG_W-1:0] rsp_tag;
  logic              rsp_last;
  logic              rsp_err;
endinterface
