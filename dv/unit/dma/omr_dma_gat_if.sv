// omr_dma_gat_if: one gather stream of the DMA engine (request or response): the fragment
// channel the bench drives and the payload channel it takes, with its ready.
interface omr_dma_gat_if
  import omr_dma_tb_cfg_pkg::*;
(
    input logic clk
);
  logic              frag_valid;
  logic              frag_ready;
  logic [ADDR_W-1:0] frag_addr;
  logic [ LEN_W-1:0] frag_len;
  logic              frag_first;
  logic              frag_last;
  logic              frag_err;
  logic              data_valid;
  logic              data_ready;
  logic [DATA_W-1:0] data_data;
  logic [KEEP_W-1:0] data_keep;
  logic              data_last;
  logic              data_err;
endinterface
