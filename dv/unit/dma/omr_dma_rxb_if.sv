// omr_dma_rxb_if: the RX buffer read port and frame release of the DMA engine; the bench's RX
// buffer model is on the other side.
interface omr_dma_rxb_if
  import omr_dma_tb_cfg_pkg::*;
(
    input logic clk
);
  logic              rd_valid;
  logic              rd_ready;
  logic [ RXH_W-1:0] rd_handle;
  logic [ LEN_W-1:0] rd_off;
  logic              d_valid;
  logic [DATA_W-1:0] d_data;
  logic              free_valid;
  logic [ RXH_W-1:0] free_handle;
endinterface
