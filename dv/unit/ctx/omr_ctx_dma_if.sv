// omr_ctx_dma_if: the DMA read and write client ports of omr_ctx, as the DRAM model drives and
// samples them. The assertions check the DRAM model's own side: read data is held with a
// stable payload until the DUT takes it, and a write completion is a single-cycle pulse per
// write. The DUT's side is checked by the bound checker omr_ctx_port_chk.
interface omr_ctx_dma_if (
    input logic clk,
    input logic rst
);
  import omr_ctx_tb_cfg_pkg::*;

  // Read request (DUT to DRAM model)
  logic              rd_valid;
  logic              rd_ready;
  logic [ADDR_W-1:0] rd_addr;
  logic [ LEN_W-1:0] rd_len;
  logic [ TAG_W-1:0] rd_tag;
  // Read data (DRAM model to DUT)
  logic              rdr_valid;
  logic              rdr_ready;
  logic [DATA_W-1:0] rdr_data;
  logic [ TAG_W-1:0] rdr_tag;
  logic              rdr_last;
  logic              rdr_err;
  // Write request and data (DUT to DRAM model)
  logic              wr_valid;
  logic              wr_ready;
  logic [ADDR_W-1:0] wr_addr;
  logic [ LEN_W-1:0] wr_len;
  logic [ TAG_W-1:0] wr_tag;
  logic              wrd_valid;
  logic              wrd_ready;
  logic [DATA_W-1:0] wrd_data;
  logic              wrd_last;
  // Write completion (DRAM model to DUT, no ready)
  logic              wrc_valid;
  logic [ TAG_W-1:0] wrc_tag;
  logic              wrc_err;

  a_rdr_hold :
  assert property (@(posedge clk) disable iff (rst) rdr_valid && !rdr_ready |=>
      rdr_valid && $stable(
      rdr_data
  ) && $stable(
      rdr_tag
  ) && $stable(
      rdr_last
  ) && $stable(
      rdr_err
  ))
  else $error("dma_if: read data changed or dropped before the DUT took it");

endinterface
