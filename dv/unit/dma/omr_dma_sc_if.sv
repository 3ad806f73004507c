// omr_dma_sc_if: one scatter port of the DMA engine (responder or requester RX): the request
// channel the bench drives, the sequence number shown during the transfer and the completion
// pulse (no ready).
interface omr_dma_sc_if
  import omr_dma_tb_cfg_pkg::*;
(
    input logic clk
);
  logic              valid;
  logic              ready;
  logic [ADDR_W-1:0] addr;
  logic [ LEN_W-1:0] len;
  logic [ RXH_W-1:0] handle;
  logic [ LEN_W-1:0] off;
  logic              free;
  logic [ TAG_W-1:0] tag;
  logic [ SEQ_W-1:0] seq;
  logic              cpl_valid;
  logic [ TAG_W-1:0] cpl_tag;
  logic              cpl_err;
endinterface
