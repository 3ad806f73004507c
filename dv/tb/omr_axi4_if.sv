// omr_axi4_if: the AXI4 manager port of one instance (m_axi_* of the wrapper), seen from
// the memory model, which drives the ready, R and B signals.
interface omr_axi4_if #(
    parameter int DATA_W = 512,
    parameter int ID_W   = 6
) (
    input logic clk,
    input logic rst
);
  logic [    ID_W-1:0] awid;
  logic [        47:0] awaddr;
  logic [         7:0] awlen;
  logic [         2:0] awsize;
  logic [         1:0] awburst;
  logic [         3:0] awcache;
  logic [         2:0] awprot;
  logic                awvalid;
  logic                awready;
  logic [  DATA_W-1:0] wdata;
  logic [DATA_W/8-1:0] wstrb;
  logic                wlast;
  logic                wvalid;
  logic                wready;
  logic [    ID_W-1:0] bid;
  logic [         1:0] bresp;
  logic                bvalid;
  logic                bready;
  logic [    ID_W-1:0] arid;
  logic [        47:0] araddr;
  logic [         7:0] arlen;
  logic [         2:0] arsize;
  logic [         1:0] arburst;
  logic [         3:0] arcache;
  logic [         2:0] arprot;
  logic                arvalid;
  logic                arready;
  logic [    ID_W-1:0] rid;
  logic [  DATA_W-1:0] rdata;
  logic [         1:0] rresp;
  logic                rlast;
  logic                rvalid;
  logic                rready;
endinterface
