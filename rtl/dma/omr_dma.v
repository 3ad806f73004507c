// omr_dma: DMA engine, AXI4 manager for the five weighted clients of the block.
// Function: reads for the descriptor, context (context cache and key unit) and gather
//   (request and response streams) clients, split into INCR bursts of at most 1 KB that never
//   cross 4 KB, with reorder-buffer space reserved at issue and data returned in request order
//   per stream, realigned to lane 0 or concatenated per gather packet (omr_dma_rd_*). Writes
//   for the context write-back, scatter (payload from the RX buffer) and completion clients,
//   realigned to the destination with strobes, W in AW order, completions after all B
//   responses, scatter sequence numbers and the in-order retirement pointer (omr_dma_scat,
//   omr_dma_wr_ctl, omr_dma_wr_data; the pointer waits at a failing responder scatter until
//   scat_err_ack). The DMA chapter of the specification describes it.
// Latency: read request to AR four cycles; R beat to client beat about nine cycles. Write
//   request to AW four cycles; source beat to W four cycles.
// Handshakes: every request, data and AXI channel is valid/ready; read responses have ready;
//   write completions, scatter completions, the RX buffer data and frame release have none.
// Events (ev_pulse bits): 0 read burst, 1 write burst, 2 read burst error, 3 write response
//   error, 4 ROB full stall, 5 read ID stall, 6 write ID stall, 7..11 read grants (descriptor,
//   context cache, key unit, gather request, gather response), 12 scatter accepted, 13 context
//   write granted, 14 completion write granted, 15 RX frame released.
`include "omr_defs.vh"

module omr_dma #(
    parameter DATA_W      = 512,
    parameter AXI_ID_W    = 6,
    parameter AXI_RD_OUT  = 64,
    parameter AXI_WR_OUT  = 32,
    parameter ROB_BYTES   = 16384,
    parameter RXBUF_BYTES = 65536
) (
    input  wire                               clk,                // core clock
    input  wire                               rst,                // synchronous reset
    // descriptor read client
    input  wire                               s_desc_rd_valid,    // read request
    output wire                               s_desc_rd_ready,    // request taken
    input  wire [                       47:0] s_desc_rd_addr,     // first byte address
    input  wire [                       12:0] s_desc_rd_len,      // length, 1 to 4096
    input  wire [                        7:0] s_desc_rd_tag,      // tag
    output wire                               m_desc_rdr_valid,   // response beat
    input  wire                               m_desc_rdr_ready,   // beat taken
    output wire [                 DATA_W-1:0] m_desc_rdr_data,    // data, packed from lane 0
    output wire [                        7:0] m_desc_rdr_tag,     // request tag
    output wire                               m_desc_rdr_last,    // last beat of the request
    output wire                               m_desc_rdr_err,     // SLVERR or DECERR
    // context cache read client
    input  wire                               s_ctx_rd_valid,     // read request
    output wire                               s_ctx_rd_ready,     // request taken
    input  wire [                       47:0] s_ctx_rd_addr,      // first byte address
    input  wire [                       12:0] s_ctx_rd_len,       // length, 1 to 4096
    input  wire [                        7:0] s_ctx_rd_tag,       // tag
    output wire                               m_ctx_rdr_valid,    // response beat
    input  wire                               m_ctx_rdr_ready,    // beat taken
    output wire [                 DATA_W-1:0] m_ctx_rdr_data,     // data, packed from lane 0
    output wire [                        7:0] m_ctx_rdr_tag,      // request tag
    output wire                               m_ctx_rdr_last,     // last beat of the request
    output wire                               m_ctx_rdr_err,      // SLVERR or DECERR
    // context cache write-back client
    input  wire                               s_ctx_wr_valid,     // write request
    output wire                               s_ctx_wr_ready,     // request taken
    input  wire [                       47:0] s_ctx_wr_addr,      // first byte address
    input  wire [                       12:0] s_ctx_wr_len,       // length, 1 to 4096
    input  wire [                        7:0] s_ctx_wr_tag,       // tag
    input  wire                               s_ctx_wrd_valid,    // write data beat
    output wire                               s_ctx_wrd_ready,    // beat taken
    input  wire [                 DATA_W-1:0] s_ctx_wrd_data,     // data, packed from lane 0
    input  wire                               s_ctx_wrd_last,     // last beat of the request
    output wire                               m_ctx_wrc_valid,    // write complete
    output wire [                        7:0] m_ctx_wrc_tag,      // request tag
    output wire                               m_ctx_wrc_err,      // SLVERR or DECERR
    // key unit walk read client (shares the context client's weight)
    input  wire                               s_ktu_rd_valid,     // read request
    output wire                               s_ktu_rd_ready,     // request taken
    input  wire [                       47:0] s_ktu_rd_addr,      // first byte address
    input  wire [                       12:0] s_ktu_rd_len,       // length, 1 to 4096
    input  wire [                        7:0] s_ktu_rd_tag,       // tag
    output wire                               m_ktu_rdr_valid,    // response beat
    input  wire                               m_ktu_rdr_ready,    // beat taken
    output wire [                 DATA_W-1:0] m_ktu_rdr_data,     // data, packed from lane 0
    output wire [                        7:0] m_ktu_rdr_tag,      // request tag
    output wire                               m_ktu_rdr_last,     // last beat of the request
    output wire                               m_ktu_rdr_err,      // SLVERR or DECERR
    // gather, requester stream
    input  wire                               s_greq_valid,       // fragment
    output wire                               s_greq_ready,       // fragment taken
    input  wire [                       47:0] s_greq_addr,        // physical address
    input  wire [                       12:0] s_greq_len,         // length, within one 4 KB page
    input  wire                               s_greq_first,       // first fragment of packet
    input  wire                               s_greq_last,        // last fragment of packet
    input  wire                               s_greq_err,         // not read: len zero bytes
    input  wire [             `OMR_TXH_W-1:0] s_greq_hdl,         // TX buffer frame handle
    output wire                               m_greq_data_valid,  // payload beat
    input  wire                               m_greq_data_ready,  // beat taken
    output wire [                 DATA_W-1:0] m_greq_data_data,   // payload
    output wire [               DATA_W/8-1:0] m_greq_data_keep,   // bytes valid
    output wire                               m_greq_data_last,   // last beat of the packet
    output wire                               m_greq_data_err,    // packet error, last beat
    output wire [             `OMR_TXH_W-1:0] m_greq_data_hdl,    // its packet's frame handle
    output wire                               m_greq_nxt_valid,   // next head beat announced
    output wire [             `OMR_TXH_W-1:0] m_greq_nxt_hdl,     // its frame handle
    // gather, response stream (first at the AXI read port)
    input  wire                               s_grsp_valid,       // fragment
    output wire                               s_grsp_ready,       // fragment taken
    input  wire [                       47:0] s_grsp_addr,        // physical address
    input  wire [                       12:0] s_grsp_len,         // length, within one 4 KB page
    input  wire                               s_grsp_first,       // first fragment of packet
    input  wire                               s_grsp_last,        // last fragment of packet
    input  wire                               s_grsp_err,         // not read: len zero bytes
    input  wire [             `OMR_TXH_W-1:0] s_grsp_hdl,         // TX buffer frame handle
    output wire                               m_grsp_data_valid,  // payload beat
    input  wire                               m_grsp_data_ready,  // beat taken
    output wire [                 DATA_W-1:0] m_grsp_data_data,   // payload
    output wire [               DATA_W/8-1:0] m_grsp_data_keep,   // bytes valid
    output wire                               m_grsp_data_last,   // last beat of the packet
    output wire                               m_grsp_data_err,    // packet error, last beat
    output wire [             `OMR_TXH_W-1:0] m_grsp_data_hdl,    // its packet's frame handle
    output wire                               m_grsp_nxt_valid,   // next head beat announced
    output wire [             `OMR_TXH_W-1:0] m_grsp_nxt_hdl,     // its frame handle
    // scatter, responder
    input  wire                               s_scr_valid,        // scatter request
    output wire                               s_scr_ready,        // request taken
    input  wire [                       47:0] s_scr_addr,         // destination address
    input  wire [                       12:0] s_scr_len,          // length, 0 to 4096
    input  wire [$clog2(RXBUF_BYTES/256)-1:0] s_scr_handle,       // RX buffer frame
    input  wire [                       12:0] s_scr_off,          // byte offset in the frame
    input  wire                               s_scr_free,         // release the frame after
    input  wire [                        7:0] s_scr_tag,          // tag
    output wire [                       15:0] m_scr_seq,          // sequence number given
    output wire                               m_scr_cpl_valid,    // scatter complete
    output wire [                        7:0] m_scr_cpl_tag,      // request tag
    output wire                               m_scr_cpl_err,      // SLVERR or DECERR
    // scatter, requester RX
    input  wire                               s_sct_valid,        // scatter request
    output wire                               s_sct_ready,        // request taken
    input  wire [                       47:0] s_sct_addr,         // destination address
    input  wire [                       12:0] s_sct_len,          // length, 0 to 4096
    input  wire [$clog2(RXBUF_BYTES/256)-1:0] s_sct_handle,       // RX buffer frame
    input  wire [                       12:0] s_sct_off,          // byte offset in the frame
    input  wire                               s_sct_free,         // release the frame after
    input  wire [                        7:0] s_sct_tag,          // tag
    output wire [                       15:0] m_sct_seq,          // sequence number given
    output wire                               m_sct_cpl_valid,    // scatter complete
    output wire [                        7:0] m_sct_cpl_tag,      // request tag
    output wire                               m_sct_cpl_err,      // SLVERR or DECERR
    output wire [                       15:0] m_scat_retire,      // scatters before are done
    input  wire                               scat_err_ack,       // oldest held error reported
    // completion write client
    input  wire                               s_cpl_wr_valid,     // write request
    output wire                               s_cpl_wr_ready,     // request taken
    input  wire [                       47:0] s_cpl_wr_addr,      // first byte address
    input  wire [                       12:0] s_cpl_wr_len,       // length, 1 to 4096
    input  wire [                        7:0] s_cpl_wr_tag,       // tag
    input  wire                               s_cpl_wrd_valid,    // write data beat
    output wire                               s_cpl_wrd_ready,    // beat taken
    input  wire [                 DATA_W-1:0] s_cpl_wrd_data,     // data, packed from lane 0
    input  wire                               s_cpl_wrd_last,     // last beat of the request
    output wire                               m_cpl_wrc_valid,    // write complete
    output wire [                        7:0] m_cpl_wrc_tag,      // request tag
    output wire                               m_cpl_wrc_err,      // SLVERR or DECERR
    // RX buffer read port and frame release
    output wire                               m_rxb_rd_valid,     // beat read request
    input  wire                               m_rxb_rd_ready,     // request taken
    output wire [$clog2(RXBUF_BYTES/256)-1:0] m_rxb_rd_handle,    // frame
    output wire [                       12:0] m_rxb_rd_off,       // beat-aligned offset
    input  wire                               s_rxb_rd_valid,     // data beat, in order
    input  wire [                 DATA_W-1:0] s_rxb_rd_data,      // data beat
    output wire                               m_rxb_free_valid,   // frame released
    output wire [$clog2(RXBUF_BYTES/256)-1:0] m_rxb_free_handle,  // released frame
    // AXI4 manager
    output wire [               AXI_ID_W-1:0] m_axi_awid,         // write ID
    output wire [                       47:0] m_axi_awaddr,       // write address
    output wire [                        7:0] m_axi_awlen,        // beats minus one
    output wire [                        2:0] m_axi_awsize,       // full bus width
    output wire [                        1:0] m_axi_awburst,      // INCR
    output wire [                        3:0] m_axi_awcache,      // normal, bufferable
    output wire [                        2:0] m_axi_awprot,       // data, secure, unprivileged
    output wire                               m_axi_awvalid,      // address valid
    input  wire                               m_axi_awready,      // address taken
    output wire [                 DATA_W-1:0] m_axi_wdata,        // write data
    output wire [               DATA_W/8-1:0] m_axi_wstrb,        // byte strobes
    output wire                               m_axi_wlast,        // last beat of the burst
    output wire                               m_axi_wvalid,       // data valid
    input  wire                               m_axi_wready,       // data taken
    input  wire [               AXI_ID_W-1:0] m_axi_bid,          // response ID
    input  wire [                        1:0] m_axi_bresp,        // write response
    input  wire                               m_axi_bvalid,       // response valid
    output wire                               m_axi_bready,       // always high
    output wire [               AXI_ID_W-1:0] m_axi_arid,         // read ID
    output wire [                       47:0] m_axi_araddr,       // read address
    output wire [                        7:0] m_axi_arlen,        // beats minus one
    output wire [                        2:0] m_axi_arsize,       // full bus width
    output wire [                        1:0] m_axi_arburst,      // INCR
    output wire [                        3:0] m_axi_arcache,      // normal, bufferable
    output wire [                        2:0] m_axi_arprot,       // data, secure, unprivileged
    output wire                               m_axi_arvalid,      // address valid
    input  wire                               m_axi_arready,      // address taken
    input  wire [               AXI_ID_W-1:0] m_axi_rid,          // read ID
    input  wire [                 DATA_W-1:0] m_axi_rdata,        // read data
    input  wire [                        1:0] m_axi_rresp,        // read response
    input  wire                               m_axi_rlast,        // last beat of the burst
    input  wire                               m_axi_rvalid,       // data valid
    output wire                               m_axi_rready,       // data taken
    // configuration, events, gauges
    input  wire [                       19:0] cfg_weight,         // 4 bits per client
    output wire [                       15:0] ev_pulse,           // event pulses
    output wire [   $clog2(AXI_RD_OUT+1)-1:0] rd_outstanding,     // read bursts outstanding
    output wire [   $clog2(AXI_WR_OUT+1)-1:0] wr_outstanding      // write bursts outstanding
);

  localparam KEEP_W = DATA_W / 8;
  localparam LANE_W = $clog2(KEEP_W);
  localparam CH_W = $clog2(ROB_BYTES / 256);
  localparam JB = $clog2(8192 / DATA_W);
  localparam RB_W = $clog2(ROB_BYTES / KEEP_W);
  localparam RID_W = $clog2(AXI_RD_OUT);
  localparam RSIDE_W = 3 + 3 + LANE_W + LANE_W + 1 + 2 + 8;
  localparam [2:0] AXI_SIZE_FULL = LANE_W[2:0];
  localparam [3:0] AXI_CACHE_NORMAL = 4'b0011;
  localparam [2:0] AXI_PROT_DATA = 3'b000;
  // Client weight fields of cfg_weight, 4 bits per client in the order of OMR_DMA_CL_*.
  localparam W_DESC = 4 * `OMR_DMA_CL_DESC;
  localparam W_CTX = 4 * `OMR_DMA_CL_CTX;
  localparam W_GATHER = 4 * `OMR_DMA_CL_GATHER;
  localparam W_SCAT = 4 * `OMR_DMA_CL_SCATTER;
  localparam W_CPL = 4 * `OMR_DMA_CL_CPL;
  // Event bits of ev_pulse.
  localparam EV_RD_BURST = 0;
  localparam EV_WR_BURST = 1;
  localparam EV_RD_ERR = 2;
  localparam EV_WR_ERR = 3;
  localparam EV_ROB_STALL = 4;
  localparam EV_RD_ID_STALL = 5;
  localparam EV_WR_ID_STALL = 6;
  localparam EV_GNT_RD = 7;
  localparam EV_GNT_SCAT = 12;
  localparam EV_GNT_CTXWR = 13;
  localparam EV_GNT_CPL = 14;
  localparam EV_RXB_FREE = 15;

  // Parameter checks at elaboration.
  generate
    if (DATA_W != 128 && DATA_W != 256 && DATA_W != 512 && DATA_W != 1024) begin : g_bad_data_w
      $error("omr_dma: DATA_W must be 128, 256, 512 or 1024");
    end
    if (AXI_ID_W < 1 || AXI_ID_W > 16) begin : g_bad_id_w
      $error("omr_dma: AXI_ID_W must be 1 to 16");
    end
    if (AXI_RD_OUT < 2 || AXI_RD_OUT > (1 << AXI_ID_W) ||
        (AXI_RD_OUT & (AXI_RD_OUT - 1)) != 0) begin : g_bad_rd_out
      $error("omr_dma: AXI_RD_OUT must be a power of two, 2 to 2**AXI_ID_W");
    end
    if (AXI_WR_OUT < 2 || AXI_WR_OUT > (1 << AXI_ID_W) ||
        (AXI_WR_OUT & (AXI_WR_OUT - 1)) != 0) begin : g_bad_wr_out
      $error("omr_dma: AXI_WR_OUT must be a power of two, 2 to 2**AXI_ID_W");
    end
    if (ROB_BYTES < 2048 || ROB_BYTES > 65536 || (ROB_BYTES & (ROB_BYTES - 1)) != 0)
    begin : g_bad_rob
      $error("omr_dma: ROB_BYTES must be a power of two, 2048 to 65536");
    end
    if (RXBUF_BYTES < 512 || (RXBUF_BYTES & (RXBUF_BYTES - 1)) != 0) begin : g_bad_rxbuf
      $error("omr_dma: RXBUF_BYTES must be a power of two of at least 512");
    end
  endgenerate

  // ------------------------------------------------------------------------------------------
  // Read path
  // ------------------------------------------------------------------------------------------
  wire [                 4:0] q_pop;
  wire                        q_push_valid;
  wire [                 2:0] q_push_stream;
  wire [          4*CH_W-1:0] q_push_chunks;
  wire [          LANE_W-1:0] q_push_lane0;
  wire [                10:0] q_push_bytes;
  wire [              JB-1:0] q_push_lastj;
  wire                        q_push_pfirst;
  wire                        q_push_plast;
  wire                        q_push_zero;
  wire [                 7:0] q_push_tag;
  wire                        idt_wr_valid;
  wire [           RID_W-1:0] idt_wr_id;
  wire [          4*CH_W-1:0] idt_wr_chunks;
  wire                        id_free_valid;
  wire [           RID_W-1:0] id_free_idx;
  wire                        ch_free_valid;
  wire [            CH_W-1:0] ch_free_idx;
  wire [                 2:0] ch_free_stream;
  wire [ROB_BYTES/KEEP_W-1:0] vbits;
  wire [ROB_BYTES/KEEP_W-1:0] ebits;
  wire                        rd_valid;
  wire [            RB_W-1:0] rd_idx;
  wire                        rd_go;
  wire [          DATA_W-1:0] rd_data;
  wire [                 4:0] out_pop;
  wire                        p_valid;
  wire [          LANE_W-1:0] p_rot;
  wire [                 2:0] p_stream;
  wire                        p_zero;
  wire                        p_flush;
  wire                        p_emit;
  wire [          LANE_W-1:0] p_fill;
  wire [            LANE_W:0] p_hi;
  wire                        p_last;
  wire                        p_err;
  wire [                 7:0] p_tag;
  wire                        r_valid;
  wire [          DATA_W-1:0] r_data;
  wire [         RSIDE_W-1:0] r_side;
  wire                        ev_rob_stall;
  wire                        ev_rd_id_stall;
  wire [                 4:0] ev_rd_grant;
  wire                        ev_rd_err;

  omr_dma_rd_issue #(
      .DATA_W    (DATA_W),
      .AXI_ID_W  (AXI_ID_W),
      .AXI_RD_OUT(AXI_RD_OUT),
      .ROB_BYTES (ROB_BYTES)
  ) u_rd_issue (
      .clk(clk),
      .rst(rst),
      .s_valid({s_grsp_valid, s_greq_valid, s_ktu_rd_valid, s_ctx_rd_valid, s_desc_rd_valid}),
      .s_ready({s_grsp_ready, s_greq_ready, s_ktu_rd_ready, s_ctx_rd_ready, s_desc_rd_ready}),
      .s_addr({s_grsp_addr, s_greq_addr, s_ktu_rd_addr, s_ctx_rd_addr, s_desc_rd_addr}),
      .s_len({s_grsp_len, s_greq_len, s_ktu_rd_len, s_ctx_rd_len, s_desc_rd_len}),
      // The gather streams' tag is the packet's frame handle, returned on its payload beats.
      .s_tag({
        {(8 - `OMR_TXH_W) {1'b0}},
        s_grsp_hdl,
        {(8 - `OMR_TXH_W) {1'b0}},
        s_greq_hdl,
        s_ktu_rd_tag,
        s_ctx_rd_tag,
        s_desc_rd_tag
      }),
      .s_first({s_grsp_first, s_greq_first, 3'b111}),
      .s_last({s_grsp_last, s_greq_last, 3'b111}),
      .s_err({s_grsp_err, s_greq_err, 3'b000}),
      .cfg_weight({cfg_weight[W_GATHER+:4], cfg_weight[W_CTX+:4], cfg_weight[W_DESC+:4]}),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .q_push_valid(q_push_valid),
      .q_push_stream(q_push_stream),
      .q_push_chunks(q_push_chunks),
      .q_push_lane0(q_push_lane0),
      .q_push_bytes(q_push_bytes),
      .q_push_lastj(q_push_lastj),
      .q_push_pfirst(q_push_pfirst),
      .q_push_plast(q_push_plast),
      .q_push_zero(q_push_zero),
      .q_push_tag(q_push_tag),
      .q_pop(q_pop),
      .idt_wr_valid(idt_wr_valid),
      .idt_wr_id(idt_wr_id),
      .idt_wr_chunks(idt_wr_chunks),
      .id_free_valid(id_free_valid),
      .id_free_idx(id_free_idx),
      .ch_free_valid(ch_free_valid),
      .ch_free_idx(ch_free_idx),
      .ch_free_stream(ch_free_stream),
      .rd_outstanding(rd_outstanding),
      .ev_rob_stall(ev_rob_stall),
      .ev_id_stall(ev_rd_id_stall),
      .ev_grant(ev_rd_grant)
  );

  omr_dma_rd_rob #(
      .DATA_W    (DATA_W),
      .AXI_ID_W  (AXI_ID_W),
      .AXI_RD_OUT(AXI_RD_OUT),
      .ROB_BYTES (ROB_BYTES)
  ) u_rd_rob (
      .clk          (clk),
      .rst          (rst),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .idt_wr_valid (idt_wr_valid),
      .idt_wr_id    (idt_wr_id),
      .idt_wr_chunks(idt_wr_chunks),
      .id_free_valid(id_free_valid),
      .id_free_idx  (id_free_idx),
      .rd_valid     (rd_valid),
      .rd_idx       (rd_idx),
      .rd_go        (rd_go),
      .rd_data      (rd_data),
      .vbits        (vbits),
      .ebits        (ebits),
      .ev_burst_err (ev_rd_err)
  );

  omr_dma_rd_drain #(
      .DATA_W    (DATA_W),
      .AXI_RD_OUT(AXI_RD_OUT),
      .ROB_BYTES (ROB_BYTES)
  ) u_rd_drain (
      .clk           (clk),
      .rst           (rst),
      .q_push_valid  (q_push_valid),
      .q_push_stream (q_push_stream),
      .q_push_chunks (q_push_chunks),
      .q_push_lane0  (q_push_lane0),
      .q_push_bytes  (q_push_bytes),
      .q_push_lastj  (q_push_lastj),
      .q_push_pfirst (q_push_pfirst),
      .q_push_plast  (q_push_plast),
      .q_push_zero   (q_push_zero),
      .q_push_tag    (q_push_tag),
      .q_pop         (q_pop),
      .vbits         (vbits),
      .ebits         (ebits),
      .rd_valid      (rd_valid),
      .rd_idx        (rd_idx),
      .rd_go         (rd_go),
      .ch_free_valid (ch_free_valid),
      .ch_free_idx   (ch_free_idx),
      .ch_free_stream(ch_free_stream),
      .out_pop       (out_pop),
      .p_valid       (p_valid),
      .p_rot         (p_rot),
      .p_stream      (p_stream),
      .p_zero        (p_zero),
      .p_flush       (p_flush),
      .p_emit        (p_emit),
      .p_fill        (p_fill),
      .p_hi          (p_hi),
      .p_last        (p_last),
      .p_err         (p_err),
      .p_tag         (p_tag)
  );

  // The ROB data of a slot is on rd_data in the cycle its slot fields are on p_*.
  omr_dma_rot #(
      .DATA_W(DATA_W),
      .SIDE_W(RSIDE_W)
  ) u_rd_rot (
      .clk    (clk),
      .rst    (rst),
      .s_valid(p_valid),
      .s_data (rd_data),
      .s_rot  (p_rot),
      .s_side ({p_stream, p_zero, p_flush, p_emit, p_fill, p_hi, p_last, p_err, p_tag}),
      .m_valid(r_valid),
      .m_data (r_data),
      .m_side (r_side)
  );

  omr_dma_rd_out #(
      .DATA_W(DATA_W)
  ) u_rd_out (
      .clk              (clk),
      .rst              (rst),
      .s_valid          (r_valid),
      .s_data           (r_data),
      .s_stream         (r_side[RSIDE_W-1-:3]),
      .s_zero           (r_side[RSIDE_W-4]),
      .s_flush          (r_side[RSIDE_W-5]),
      .s_emit           (r_side[RSIDE_W-6]),
      .s_fill           (r_side[RSIDE_W-7-:LANE_W]),
      .s_hi             (r_side[LANE_W+10:10]),
      .s_last           (r_side[9]),
      .s_err            (r_side[8]),
      .s_tag            (r_side[7:0]),
      .out_pop          (out_pop),
      .m_desc_rdr_valid (m_desc_rdr_valid),
      .m_desc_rdr_ready (m_desc_rdr_ready),
      .m_desc_rdr_data  (m_desc_rdr_data),
      .m_desc_rdr_tag   (m_desc_rdr_tag),
      .m_desc_rdr_last  (m_desc_rdr_last),
      .m_desc_rdr_err   (m_desc_rdr_err),
      .m_ctx_rdr_valid  (m_ctx_rdr_valid),
      .m_ctx_rdr_ready  (m_ctx_rdr_ready),
      .m_ctx_rdr_data   (m_ctx_rdr_data),
      .m_ctx_rdr_tag    (m_ctx_rdr_tag),
      .m_ctx_rdr_last   (m_ctx_rdr_last),
      .m_ctx_rdr_err    (m_ctx_rdr_err),
      .m_ktu_rdr_valid  (m_ktu_rdr_valid),
      .m_ktu_rdr_ready  (m_ktu_rdr_ready),
      .m_ktu_rdr_data   (m_ktu_rdr_data),
      .m_ktu_rdr_tag    (m_ktu_rdr_tag),
      .m_ktu_rdr_last   (m_ktu_rdr_last),
      .m_ktu_rdr_err    (m_ktu_rdr_err),
      .m_greq_data_valid(m_greq_data_valid),
      .m_greq_data_ready(m_greq_data_ready),
      .m_greq_data_data (m_greq_data_data),
      .m_greq_data_keep (m_greq_data_keep),
      .m_greq_data_last (m_greq_data_last),
      .m_greq_data_err  (m_greq_data_err),
      .m_greq_data_hdl  (m_greq_data_hdl),
      .m_greq_nxt_valid (m_greq_nxt_valid),
      .m_greq_nxt_hdl   (m_greq_nxt_hdl),
      .m_grsp_data_valid(m_grsp_data_valid),
      .m_grsp_data_ready(m_grsp_data_ready),
      .m_grsp_data_data (m_grsp_data_data),
      .m_grsp_data_keep (m_grsp_data_keep),
      .m_grsp_data_last (m_grsp_data_last),
      .m_grsp_data_err  (m_grsp_data_err),
      .m_grsp_data_hdl  (m_grsp_data_hdl),
      .m_grsp_nxt_valid (m_grsp_nxt_valid),
      .m_grsp_nxt_hdl   (m_grsp_nxt_hdl)
  );

  // ------------------------------------------------------------------------------------------
  // Write path
  // ------------------------------------------------------------------------------------------
  wire              swr_valid;
  wire              swr_ready;
  wire [      47:0] swr_addr;
  wire [      12:0] swr_len;
  wire [       7:0] swr_tag;
  wire              swr_port;
  wire [LANE_W-1:0] swr_lane0;
  wire              sdat_valid;
  wire              sdat_ready;
  wire [DATA_W-1:0] sdat_data;
  wire              wq_valid;
  wire              wq_ready;
  wire [       1:0] wq_src;
  wire [LANE_W-1:0] wq_slane;
  wire [LANE_W-1:0] wq_dlane;
  wire [      12:0] wq_len;
  wire              bb_rsv;
  wire              bb_valid;
  wire              bb_ready;
  wire [      JB:0] bb_beats;
  wire              ev_scat_accept;
  wire              ev_rxb_free;
  wire              ev_wr_err;
  wire              ev_wr_id_stall;
  wire [       2:0] ev_wr_grant;

  omr_dma_scat #(
      .DATA_W     (DATA_W),
      .RXBUF_BYTES(RXBUF_BYTES)
  ) u_scat (
      .clk              (clk),
      .rst              (rst),
      .s_scr_valid      (s_scr_valid),
      .s_scr_ready      (s_scr_ready),
      .s_scr_addr       (s_scr_addr),
      .s_scr_len        (s_scr_len),
      .s_scr_handle     (s_scr_handle),
      .s_scr_off        (s_scr_off),
      .s_scr_free       (s_scr_free),
      .s_scr_tag        (s_scr_tag),
      .m_scr_seq        (m_scr_seq),
      .s_sct_valid      (s_sct_valid),
      .s_sct_ready      (s_sct_ready),
      .s_sct_addr       (s_sct_addr),
      .s_sct_len        (s_sct_len),
      .s_sct_handle     (s_sct_handle),
      .s_sct_off        (s_sct_off),
      .s_sct_free       (s_sct_free),
      .s_sct_tag        (s_sct_tag),
      .m_sct_seq        (m_sct_seq),
      .m_rxb_rd_valid   (m_rxb_rd_valid),
      .m_rxb_rd_ready   (m_rxb_rd_ready),
      .m_rxb_rd_handle  (m_rxb_rd_handle),
      .m_rxb_rd_off     (m_rxb_rd_off),
      .s_rxb_rd_valid   (s_rxb_rd_valid),
      .s_rxb_rd_data    (s_rxb_rd_data),
      .m_rxb_free_valid (m_rxb_free_valid),
      .m_rxb_free_handle(m_rxb_free_handle),
      .m_swr_valid      (swr_valid),
      .m_swr_ready      (swr_ready),
      .m_swr_addr       (swr_addr),
      .m_swr_len        (swr_len),
      .m_swr_tag        (swr_tag),
      .m_swr_port       (swr_port),
      .m_swr_lane0      (swr_lane0),
      .m_sdat_valid     (sdat_valid),
      .m_sdat_ready     (sdat_ready),
      .m_sdat_data      (sdat_data),
      .ev_accept        (ev_scat_accept),
      .ev_free          (ev_rxb_free)
  );

  omr_dma_wr_ctl #(
      .DATA_W    (DATA_W),
      .AXI_ID_W  (AXI_ID_W),
      .AXI_WR_OUT(AXI_WR_OUT)
  ) u_wr_ctl (
      .clk            (clk),
      .rst            (rst),
      .s_ctx_wr_valid (s_ctx_wr_valid),
      .s_ctx_wr_ready (s_ctx_wr_ready),
      .s_ctx_wr_addr  (s_ctx_wr_addr),
      .s_ctx_wr_len   (s_ctx_wr_len),
      .s_ctx_wr_tag   (s_ctx_wr_tag),
      .s_cpl_wr_valid (s_cpl_wr_valid),
      .s_cpl_wr_ready (s_cpl_wr_ready),
      .s_cpl_wr_addr  (s_cpl_wr_addr),
      .s_cpl_wr_len   (s_cpl_wr_len),
      .s_cpl_wr_tag   (s_cpl_wr_tag),
      .s_swr_valid    (swr_valid),
      .s_swr_ready    (swr_ready),
      .s_swr_addr     (swr_addr),
      .s_swr_len      (swr_len),
      .s_swr_tag      (swr_tag),
      .s_swr_port     (swr_port),
      .s_swr_lane0    (swr_lane0),
      .cfg_weight     ({cfg_weight[W_CPL+:4], cfg_weight[W_SCAT+:4], cfg_weight[W_CTX+:4]}),
      .wq_valid       (wq_valid),
      .wq_ready       (wq_ready),
      .wq_src         (wq_src),
      .wq_slane       (wq_slane),
      .wq_dlane       (wq_dlane),
      .wq_len         (wq_len),
      .bb_rsv         (bb_rsv),
      .bb_ready       (bb_ready),
      .bb_valid       (bb_valid),
      .bb_beats       (bb_beats),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (m_axi_bready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp),
      .m_ctx_wrc_valid(m_ctx_wrc_valid),
      .m_ctx_wrc_tag  (m_ctx_wrc_tag),
      .m_ctx_wrc_err  (m_ctx_wrc_err),
      .m_cpl_wrc_valid(m_cpl_wrc_valid),
      .m_cpl_wrc_tag  (m_cpl_wrc_tag),
      .m_cpl_wrc_err  (m_cpl_wrc_err),
      .m_scr_cpl_valid(m_scr_cpl_valid),
      .m_scr_cpl_tag  (m_scr_cpl_tag),
      .m_scr_cpl_err  (m_scr_cpl_err),
      .m_sct_cpl_valid(m_sct_cpl_valid),
      .m_sct_cpl_tag  (m_sct_cpl_tag),
      .m_sct_cpl_err  (m_sct_cpl_err),
      .m_scat_retire  (m_scat_retire),
      .scat_err_ack   (scat_err_ack),
      .wr_outstanding (wr_outstanding),
      .ev_wr_err      (ev_wr_err),
      .ev_id_stall    (ev_wr_id_stall),
      .ev_grant       (ev_wr_grant)
  );

  omr_dma_wr_data #(
      .DATA_W(DATA_W)
  ) u_wr_data (
      .clk            (clk),
      .rst            (rst),
      .wq_valid       (wq_valid),
      .wq_ready       (wq_ready),
      .wq_src         (wq_src),
      .wq_slane       (wq_slane),
      .wq_dlane       (wq_dlane),
      .wq_len         (wq_len),
      .bb_rsv         (bb_rsv),
      .bb_ready       (bb_ready),
      .bb_valid       (bb_valid),
      .bb_beats       (bb_beats),
      .s_ctx_wrd_valid(s_ctx_wrd_valid),
      .s_ctx_wrd_ready(s_ctx_wrd_ready),
      .s_ctx_wrd_data (s_ctx_wrd_data),
      .s_ctx_wrd_last (s_ctx_wrd_last),
      .s_cpl_wrd_valid(s_cpl_wrd_valid),
      .s_cpl_wrd_ready(s_cpl_wrd_ready),
      .s_cpl_wrd_data (s_cpl_wrd_data),
      .s_cpl_wrd_last (s_cpl_wrd_last),
      .s_sdat_valid   (sdat_valid),
      .s_sdat_ready   (sdat_ready),
      .s_sdat_data    (sdat_data),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast)
  );

  // ------------------------------------------------------------------------------------------
  // AXI constants, events
  // ------------------------------------------------------------------------------------------
  assign m_axi_awsize  = AXI_SIZE_FULL;
  assign m_axi_awburst = `OMR_AXI_BURST_INCR;
  assign m_axi_awcache = AXI_CACHE_NORMAL;
  assign m_axi_awprot  = AXI_PROT_DATA;
  assign m_axi_arsize  = AXI_SIZE_FULL;
  assign m_axi_arburst = `OMR_AXI_BURST_INCR;
  assign m_axi_arcache = AXI_CACHE_NORMAL;
  assign m_axi_arprot  = AXI_PROT_DATA;

  reg [15:0] ev_reg;

  always @(posedge clk) begin
    if (rst) begin
      ev_reg <= 16'd0;
    end else begin
      ev_reg[EV_RD_BURST]    <= m_axi_arvalid && m_axi_arready;
      ev_reg[EV_WR_BURST]    <= m_axi_awvalid && m_axi_awready;
      ev_reg[EV_RD_ERR]      <= ev_rd_err;
      ev_reg[EV_WR_ERR]      <= ev_wr_err;
      ev_reg[EV_ROB_STALL]   <= ev_rob_stall;
      ev_reg[EV_RD_ID_STALL] <= ev_rd_id_stall;
      ev_reg[EV_WR_ID_STALL] <= ev_wr_id_stall;
      ev_reg[EV_GNT_RD+:5]   <= ev_rd_grant;
      ev_reg[EV_GNT_SCAT]    <= ev_scat_accept;
      ev_reg[EV_GNT_CTXWR]   <= ev_wr_grant[0];
      ev_reg[EV_GNT_CPL]     <= ev_wr_grant[2];
      ev_reg[EV_RXB_FREE]    <= ev_rxb_free;
    end
  end

  assign ev_pulse = ev_reg;

  // The scatter grant is counted at acceptance (EV_GNT_SCAT), not at the write arbiter.
  // verilator lint_off UNUSEDSIGNAL
  wire unused_ev = ev_wr_grant[1];
  // verilator lint_on UNUSEDSIGNAL

endmodule
