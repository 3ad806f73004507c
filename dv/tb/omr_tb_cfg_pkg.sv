// omr_tb_cfg_pkg: sizes of the configuration under test, as the Architecture chapter's
// Configurations table and the Unit interfaces chapter's Configuration parameters give them.
// -DCFG_BOOT selects boot-25g; the default is enclosure-100g.
package omr_tb_cfg_pkg;
`ifdef CFG_BOOT
  localparam string CFG_NAME = "boot_25g";
  localparam int DATA_W = 128;
  localparam int NUM_QP = 64;
  localparam int NUM_RAW = 4;
  localparam int NUM_CQ = 16;
  localparam int CTX_ENTRIES = 16;
  localparam int CTX_WAYS = 2;
  localparam int CTX_ROB = 16;
  localparam int DESC_CELLS = 8;
  localparam int DESC_SLOTS = 4;
  localparam int KEY_ENTRIES = 16;
  localparam int AXI_RD_OUT = 8;
  localparam int AXI_WR_OUT = 8;
  localparam int TXBUF_BYTES = 4096;
  localparam int RXBUF_BYTES = 8192;
  localparam int MAX_MTU = 1024;
  // Responder read-request table entries (Architecture, Configurations: read table).
  localparam int RDREQ_ENTRIES = 16;
  // Retransmit timer wheel slots (Requester retransmission chapter, Parameters and ports).
  localparam int TIMER_SLOTS = 64;
  // Port rate the MAC model paces to (the configuration's name).
  localparam int LINK_GBPS = 25;
`else
  localparam string CFG_NAME = "enclosure_100g";
  localparam int DATA_W = 512;
  localparam int NUM_QP = 16384;
  localparam int NUM_RAW = 64;
  localparam int NUM_CQ = 1024;
  localparam int CTX_ENTRIES = 512;
  localparam int CTX_WAYS = 4;
  localparam int CTX_ROB = 256;
  localparam int DESC_CELLS = 256;
  localparam int DESC_SLOTS = 8;
  localparam int KEY_ENTRIES = 128;
  localparam int AXI_RD_OUT = 64;
  localparam int AXI_WR_OUT = 32;
  localparam int TXBUF_BYTES = 32768;
  localparam int RXBUF_BYTES = 65536;
  localparam int MAX_MTU = 4096;
  localparam int RDREQ_ENTRIES = 256;
  localparam int TIMER_SLOTS = 1024;
  localparam int LINK_GBPS = 100;
`endif
  localparam int KEEP_W = DATA_W / 8;
  localparam int AXI_ID_W = 6;
  localparam int QID_W = $clog2(NUM_QP + NUM_RAW);
  // Clock periods in ps: core_clk 400 MHz, mac_clk 312.5 MHz.
  localparam int CORE_PERIOD_PS = 2500;
  localparam int MAC_PERIOD_PS = 3200;
endpackage
