// omr_dma_tb_cfg_pkg: configuration of the DMA engine unit testbench.
// One of the defines CFG_ENCLOSURE or CFG_BOOT selects the shipped configuration whose
// parameters the bench passes to omr_dma (specification, Unit interfaces, Configuration
// parameters). Every width and size of the bench's interfaces and classes comes from here.
package omr_dma_tb_cfg_pkg;

`ifdef CFG_BOOT
  localparam string CFG_NAME = "boot-25g";
  localparam int DATA_W = 128;
  localparam int AXI_RD_OUT = 8;
  localparam int AXI_WR_OUT = 8;
  localparam int ROB_BYTES = 2048;
  localparam int RXBUF_BYTES = 8192;
`elsif CFG_ENCLOSURE
  localparam string CFG_NAME = "enclosure-100g";
  localparam int DATA_W = 512;
  localparam int AXI_RD_OUT = 64;
  localparam int AXI_WR_OUT = 32;
  localparam int ROB_BYTES = 16384;
  localparam int RXBUF_BYTES = 65536;
`else
  // Neither configuration define is given: stop the compilation here.
  `omr_dma_tb_needs_CFG_ENCLOSURE_or_CFG_BOOT
`endif

  localparam int AXI_ID_W = 6;
  localparam int KEEP_W = DATA_W / 8;
  localparam int LANE_W = $clog2(KEEP_W);
  localparam int ADDR_W = 48;
  localparam int LEN_W = 13;
  localparam int TAG_W = 8;
  localparam int SEQ_W = 16;
  localparam int RXH_W = $clog2(RXBUF_BYTES / 256);
  localparam int NUM_HANDLES = 1 << RXH_W;
  localparam int RD_OUT_W = $clog2(AXI_RD_OUT + 1);
  localparam int WR_OUT_W = $clog2(AXI_WR_OUT + 1);
  localparam int EV_W = 16;
  localparam int MAX_LEN = 4096;
  localparam int PAGE_BYTES = 4096;
  localparam int BURST_MAX_BYTES = 1024;
  // The same sizes as 64-bit values, for address arithmetic.
  localparam longint unsigned KEEP_L = 64'(KEEP_W);
  localparam longint unsigned PAGE_L = 64'(PAGE_BYTES);

  // AXI response codes.
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // Read client ports of the engine, in the order of the event bits 7 to 9.
  localparam int RD_DESC = 0;
  localparam int RD_CTX = 1;
  localparam int RD_KTU = 2;
  localparam int NUM_RD = 3;
  // Gather streams: request (event bit 10) and response (event bit 11).
  localparam int G_REQ = 0;
  localparam int G_RSP = 1;
  // Write clients: context write-back and completion.
  localparam int WR_CTX = 0;
  localparam int WR_CPL = 1;
  // Scatter ports: responder and requester RX.
  localparam int SC_SCR = 0;
  localparam int SC_SCT = 1;

  // Event bits of ev_pulse (the DMA chapter, Events).
  localparam int EV_RD_BURST = 0;
  localparam int EV_WR_BURST = 1;
  localparam int EV_RD_ERR = 2;
  localparam int EV_WR_ERR = 3;
  localparam int EV_ROB_STALL = 4;
  localparam int EV_RID_STALL = 5;
  localparam int EV_WID_STALL = 6;
  localparam int EV_GNT_DESC = 7;
  localparam int EV_GNT_CTX = 8;
  localparam int EV_GNT_KTU = 9;
  localparam int EV_GNT_GREQ = 10;
  localparam int EV_GNT_GRSP = 11;
  localparam int EV_SCAT = 12;
  localparam int EV_GNT_CTXWR = 13;
  localparam int EV_GNT_CPL = 14;
  localparam int EV_RXB_FREE = 15;

  typedef logic [DATA_W-1:0] data_t;
  typedef logic [KEEP_W-1:0] keep_t;
  typedef logic [ADDR_W-1:0] addr_t;

  function automatic string rd_name(int c);
    case (c)
      RD_DESC: return "desc";
      RD_CTX:  return "ctx";
      default: return "ktu";
    endcase
  endfunction

  function automatic string gat_name(int s);
    return (s == G_REQ) ? string'("greq") : string'("grsp");
  endfunction

  function automatic string wr_name(int c);
    return (c == WR_CTX) ? string'("ctx_wr") : string'("cpl_wr");
  endfunction

  function automatic string sc_name(int p);
    return (p == SC_SCR) ? string'("scr") : string'("sct");
  endfunction
endpackage
