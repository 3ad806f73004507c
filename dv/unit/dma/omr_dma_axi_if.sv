// omr_dma_axi_if: the AXI4 manager port of the DMA engine; the bench's memory model is the
// subordinate.
interface omr_dma_axi_if
  import omr_dma_tb_cfg_pkg::*;
(
    input logic clk
);
  logic [AXI_ID_W-1:0] awid;
  logic [  ADDR_W-1:0] awaddr;
  logic [         7:0] awlen;
  logic [         2:0] awsize;
  logic [         1:0] awburst;
  logic [         3:0] awcache;
  logic [         2:0] awprot;
  logic                awvalid;
  logic                awready;
  logic [  DATA_W-1:0] wdata;
  logic [  KEEP_W-1:0] wstrb;
  logic                wlast;
  logic                wvalid;
  logic                wready;
  logic [AXI_ID_W-1:0] bid;
  logic [         1:0] bresp;
  logic                bvalid;
  logic                bready;
  logic [AXI_ID_W-1:0] arid;
  logic [  ADDR_W-1:0] araddr;
  logic [         7:0] arlen;
  logic [         2:0] arsize;
  logic [         1:0] arburst;
  logic [         3:0] arcache;
  logic [         2:0] arprot;
  logic                arvalid;
  logic                arready;
  logic [AXI_ID_W-1:0] rid;
  logic [  DATA_W-1:0] rdata;
  logic [         1:0] rresp;
  logic                rlast;
  logic                rvalid;
  logic                rready;
endinterface
