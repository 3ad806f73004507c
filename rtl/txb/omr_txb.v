// omr_txb: TX frame builder.
// Function: builds Ethernet II / 802.1Q / IPv4 / UDP / transport-header frames with the CRC-32
//   trailer from header descriptors and gathered payload, three classes: requests (reqhd with
//   greq_data), read responses (rsphd with grsp_data) and ACKs (ackhd, header only). Payload
//   is stored in one single-port buffer of double-width rows holding one ring per payload
//   class; the senders reserve space with credits of 64-byte blocks, returned on m_*cr_*.
//   Whole frames are sent ACK first, then read responses, then requests, each only when all
//   its payload is stored; the frame is set up for egress while its CRC and UDP checksum are
//   finished, and its first beat leaves when they are known. A frame with a gather error is
//   dropped and reported on m_err.
// Latency: last CRC beat to first beat into the TX FIFO the CRC cell's latency plus 3 core
//   cycles (2 for the checksum finisher, 1 for the beat generator's output register) when
//   the frame's setup (5 cycles from its last row write) is done by then; the TX FIFO streams
//   (cut-through): a beat reaches mac_clk about STAGES + 2 mac_clk cycles after it is written.
// Handshakes: every s_/m_ channel is valid/ready except the credit returns (pulses) and the
//   MAC port (AXI4-Stream on mac_clk). Initial credits: REQ_CREDITS and RSP_CREDITS blocks,
//   also driven as constants on reqcr_init and rspcr_init.
`include "omr_defs.vh"

module omr_txb #(
    parameter DATA_W = 512,  // data path width: 128 or 512
    parameter TXBUF_BYTES = 32768,  // packet buffer bytes
    parameter MAX_MTU = 4096,  // largest payload bytes per frame
    parameter QID_W = 15,  // queue index width
    // Credit split of the buffer in 64-byte blocks: responses get a quarter of it, but at
    // least one largest frame (ceil((82 + MAX_MTU) / 64) blocks), rounded up to an even count;
    // requests get the rest. 384 / 128 at enclosure-100g, 46 / 18 at boot-25g.
    parameter RSP_CREDITS = 2 * ((((TXBUF_BYTES / 256 > (MAX_MTU + 145) / 64) ?
        TXBUF_BYTES / 256 : (MAX_MTU + 145) / 64) + 1) / 2),
    parameter REQ_CREDITS = TXBUF_BYTES / 64 - RSP_CREDITS,
    // Frame handles per payload class: one per frame the credits allow (at least two blocks
    // each), rounded up to a power of two, at most 64: 64 / 64 at enclosure-100g, 32 / 16 at
    // boot-25g.
    parameter REQ_HANDLES = (REQ_CREDITS / 2 > 32) ? 64 : ((REQ_CREDITS / 2 > 16) ? 32 : 16),
    parameter RSP_HANDLES = (RSP_CREDITS / 2 > 32) ? 64 : ((RSP_CREDITS / 2 > 16) ? 32 :
        ((RSP_CREDITS / 2 > 8) ? 16 : 8))
) (
    // core clock domain
    input  wire                  clk,                // core clock
    input  wire                  rst,                // core reset, synchronous, active high
    // request headers (segmenter) and payload (DMA gather request stream)
    input  wire                  s_reqhd_valid,      // header descriptor offered
    output wire                  s_reqhd_ready,      // header descriptor taken
    input  wire [ `OMR_HD_W-1:0] s_reqhd_desc,       // header descriptor
    input  wire [`OMR_TXH_W-1:0] s_reqhd_hdl,        // its frame handle
    input  wire                  s_greq_data_valid,  // payload beat offered
    output wire                  s_greq_data_ready,  // payload beat taken
    input  wire [    DATA_W-1:0] s_greq_data_data,   // payload beat, byte 0 in lane 0
    input  wire [  DATA_W/8-1:0] s_greq_data_keep,   // byte enables
    input  wire                  s_greq_data_last,   // last beat of a packet's payload
    input  wire                  s_greq_data_err,    // gather error (on the last beat)
    input  wire [`OMR_TXH_W-1:0] s_greq_data_hdl,    // the beat's frame handle
    input  wire                  s_greq_nxt_valid,   // next cycle's head beat announced
    input  wire [`OMR_TXH_W-1:0] s_greq_nxt_hdl,     // its frame handle
    // read response headers (responder) and payload (DMA gather response stream)
    input  wire                  s_rsphd_valid,      // header descriptor offered
    output wire                  s_rsphd_ready,      // header descriptor taken
    input  wire [ `OMR_HD_W-1:0] s_rsphd_desc,       // header descriptor
    input  wire [`OMR_TXH_W-1:0] s_rsphd_hdl,        // its frame handle
    input  wire                  s_grsp_data_valid,  // payload beat offered
    output wire                  s_grsp_data_ready,  // payload beat taken
    input  wire [    DATA_W-1:0] s_grsp_data_data,   // payload beat
    input  wire [  DATA_W/8-1:0] s_grsp_data_keep,   // byte enables
    input  wire                  s_grsp_data_last,   // last beat of a packet's payload
    input  wire                  s_grsp_data_err,    // gather error (on the last beat)
    input  wire [`OMR_TXH_W-1:0] s_grsp_data_hdl,    // the beat's frame handle
    input  wire                  s_grsp_nxt_valid,   // next cycle's head beat announced
    input  wire [`OMR_TXH_W-1:0] s_grsp_nxt_hdl,     // its frame handle
    // ACK and NAK headers (responder), no payload
    input  wire                  s_ackhd_valid,      // header descriptor offered
    output wire                  s_ackhd_ready,      // header descriptor taken
    input  wire [ `OMR_HD_W-1:0] s_ackhd_desc,       // header descriptor (PAYLEN ignored)
    // credits returned, in 64-byte blocks (no ready)
    output wire                  m_reqcr_valid,      // request credits returned
    output wire [           9:0] m_reqcr_amt,        // blocks
    output wire                  m_rspcr_valid,      // response credits returned
    output wire [           9:0] m_rspcr_amt,        // blocks
    output wire [           9:0] reqcr_init,         // initial request credits (constant)
    output wire [           9:0] rspcr_init,         // initial response credits (constant)
    // free frame handles for the senders, taken with a frame's credits
    output wire                  m_reqhdl_valid,     // a request frame handle offered
    input  wire                  m_reqhdl_ready,     // taken
    output wire [`OMR_TXH_W-1:0] m_reqhdl_hdl,       // the handle
    output wire                  m_rsphdl_valid,     // a response frame handle offered
    input  wire                  m_rsphdl_ready,     // taken
    output wire [`OMR_TXH_W-1:0] m_rsphdl_hdl,       // the handle
    // request frames whose payload is all in the buffer, by handle (pulse, no ready)
    output reg                   m_reqin_done,       // one request frame's last payload read
    output reg  [`OMR_TXH_W-1:0] m_reqin_hdl,        // that frame's handle
    // gather errors to the error controller
    output wire                  m_err_valid,        // error report
    input  wire                  m_err_ready,        // report taken
    output wire [     QID_W-1:0] m_err_qid,          // queue
    output wire [`OMR_ERR_W-1:0] m_err_code,         // OMR_ERR_AXI_GATHER
    // configuration (stable while frames are in flight)
    input  wire [          47:0] cfg_local_mac,      // Ethernet source address
    input  wire [          31:0] cfg_local_ip,       // IPv4 source address
    input  wire [          15:0] cfg_udp_port,       // UDP destination port
    input  wire [           7:0] cfg_ttl,            // IPv4 time to live
    // events
    output wire [ `OMR_EV_W-1:0] ev_pulse,           // one-cycle event pulses
    // frames in wire order, for the trace: class c at [c] (0 ACK, 1 response, 2 request)
    output wire [           2:0] m_trc_valid,        // a frame queued for the wire (pulse)
    output wire [ `OMR_HD_W-1:0] m_trc_desc,         // its header descriptor
    // MAC clock domain: AXI4-Stream TX manager
    input  wire                  mac_clk,            // MAC clock
    input  wire                  mac_rst,            // MAC reset, synchronous, active high
    output wire [    DATA_W-1:0] m_axis_tx_tdata,    // beat data, byte 0 in [7:0]
    output wire [  DATA_W/8-1:0] m_axis_tx_tkeep,    // byte enables
    output wire                  m_axis_tx_tlast,    // last beat
    output wire                  m_axis_tx_tuser,    // 1 with tlast: frame aborted
    output wire                  m_axis_tx_tvalid,   // beat valid
    input  wire                  m_axis_tx_tready    // beat taken
);

  localparam KEEP_W = DATA_W / 8;
  localparam BLK_BYTES = `OMR_BLK_BYTES;
  localparam ROW_BYTES = 2 * KEEP_W;
  localparam MAXFR_BLOCKS = (MAX_MTU + 145) / 64;
  localparam REQ_ROWS = REQ_CREDITS * BLK_BYTES / ROW_BYTES;
  localparam RSP_ROWS = RSP_CREDITS * BLK_BYTES / ROW_BYTES;
  localparam TOTAL_ROWS = REQ_ROWS + RSP_ROWS;
  localparam ROW_AW = $clog2(TOTAL_ROWS);
  // The TX FIFO holds one largest frame and half of the next, so that the egress can move a
  // whole frame out of the packet buffer while the MAC drains the one before.
  localparam MAXFR_BEATS = (MAX_MTU + `OMR_HDRS_LEN + `OMR_VLAN_LEN + `OMR_CRC_LEN + KEEP_W - 1) /
      KEEP_W;
  localparam TXF_DEPTH = 1 << $clog2(MAXFR_BEATS + MAXFR_BEATS / 2);
  localparam TXF_W = DATA_W + KEEP_W;
  localparam PEND_PAY = 8;
  localparam PEND_ACK = 4;
  localparam QH_W = $clog2(REQ_HANDLES);
  localparam SH_W = $clog2(RSP_HANDLES);
  // Event bits of ev_pulse.
  localparam EV_ACK_FRAME = 0;
  localparam EV_RSP_FRAME = 1;
  localparam EV_REQ_FRAME = 2;
  localparam EV_ACK_BEAT = 3;
  localparam EV_RSP_BEAT = 4;
  localparam EV_REQ_BEAT = 5;
  localparam EV_DROP = 6;
  localparam EV_IDLE = 7;
  localparam EV_STALL = 8;
  localparam EV_REQ_IN = 9;
  localparam EV_RSP_IN = 10;

  generate
    if (DATA_W != 128 && DATA_W != 512) begin : g_bad_data_w
      $error("omr_txb: DATA_W must be 128 or 512");
    end
    if (MAX_MTU < 256 || MAX_MTU > 4096) begin : g_bad_mtu
      $error("omr_txb: MAX_MTU must be 256 to 4096");
    end
    if (REQ_CREDITS < MAXFR_BLOCKS || RSP_CREDITS < MAXFR_BLOCKS) begin : g_bad_split
      $error("omr_txb: each class needs credits for at least one largest frame");
    end
    if (REQ_CREDITS + RSP_CREDITS > TXBUF_BYTES / BLK_BYTES) begin : g_bad_total
      $error("omr_txb: REQ_CREDITS + RSP_CREDITS exceed the buffer");
    end
    if ((REQ_CREDITS * BLK_BYTES) % ROW_BYTES != 0 || (RSP_CREDITS * BLK_BYTES) % ROW_BYTES != 0)
    begin : g_bad_rows
      $error("omr_txb: each class's credits must fill whole buffer rows");
    end
    if (REQ_CREDITS > 1023 || RSP_CREDITS > 1023) begin : g_bad_credit_w
      $error("omr_txb: credits must fit in 10 bits");
    end
    if (REQ_HANDLES < 2 || REQ_HANDLES > 64 || (REQ_HANDLES & (REQ_HANDLES - 1)) != 0 ||
        RSP_HANDLES < 2 || RSP_HANDLES > 64 || (RSP_HANDLES & (RSP_HANDLES - 1)) != 0)
    begin : g_bad_handles
      $error("omr_txb: REQ_HANDLES and RSP_HANDLES must be powers of two from 2 to 64");
    end
    if (QID_W < 1 || QID_W > `OMR_QIDF_W) begin : g_bad_qid_w
      $error("omr_txb: QID_W must be 1 to 16");
    end
  endgenerate

  assign reqcr_init = REQ_CREDITS[9:0];
  assign rspcr_init = RSP_CREDITS[9:0];

  // ------------------------------------------------------------------------------------------
  // Ingress per class: 0 ACK, 1 read response, 2 request.
  // ------------------------------------------------------------------------------------------
  wire [             2:0] frm_valid;
  wire [             2:0] frm_ready;
  wire [ 3*`OMR_HD_W-1:0] frm_desc;
  wire [    3*ROW_AW-1:0] frm_row;
  wire [             2:0] frm_err;
  wire [            47:0] frm_ip_csum;
  wire [             2:0] sum_valid;
  wire [             2:0] sum_ready;
  wire [            47:0] sum_udp_csum;
  wire [            95:0] sum_crc;
  wire [            47:0] sum_raw_ip;
  wire [            11:0] sum_raw_patch;
  wire                    rsp_wr_valid;
  wire                    rsp_wr_ready;
  wire [      ROW_AW-1:0] rsp_wr_addr;
  wire [    2*DATA_W-1:0] rsp_wr_data;
  wire [             1:0] rsp_wr_mask;
  wire                    req_wr_valid;
  wire                    req_wr_ready;
  wire [      ROW_AW-1:0] req_wr_addr;
  wire [    2*DATA_W-1:0] req_wr_data;
  wire [             1:0] req_wr_mask;
  wire                    ev_req_in;
  wire                    ev_rsp_in;
  wire                    req_in_done;
  wire                    rsp_in_done;
  wire [        QH_W-1:0] req_in_hdl;
  wire [        SH_W-1:0] rsp_in_hdl;
  wire [3*`OMR_TXH_W-1:0] frm_hdl;
  wire [        QH_W-1:0] req_frm_hdl;
  wire [        SH_W-1:0] rsp_frm_hdl;

  /* verilator lint_off PINCONNECTEMPTY */
  // The ACK class has no payload port, no buffer writes and no payload event.
  omr_txb_ing #(
      .DATA_W    (DATA_W),
      .PAYLOAD   (0),
      .ROW_AW    (ROW_AW),
      .ROW_BASE  (0),
      .ROW_NUM   (REQ_ROWS),
      .PEND_DEPTH(PEND_ACK),
      .NH        (2),
      .QID_W     (QID_W)
  ) u_ing_ack (
      .clk            (clk),
      .rst            (rst),
      .s_hd_valid     (s_ackhd_valid),
      .s_hd_ready     (s_ackhd_ready),
      .s_hd_desc      (s_ackhd_desc),
      .s_hd_hdl       (1'b0),
      .s_data_valid   (1'b0),
      .s_data_ready   (),
      .s_data         ({DATA_W{1'b0}}),
      .s_keep         ({KEEP_W{1'b0}}),
      .s_last         (1'b0),
      .s_err          (1'b0),
      .s_data_hdl     (1'b0),
      .s_nxt_valid    (1'b0),
      .s_nxt_hdl      (1'b0),
      .cfg_local_ip   (cfg_local_ip),
      .cfg_udp_port   (cfg_udp_port),
      .cfg_ttl        (cfg_ttl),
      .m_wr_valid     (),
      .m_wr_ready     (1'b0),
      .m_wr_addr      (),
      .m_wr_data      (),
      .m_wr_mask      (),
      .m_frm_valid    (frm_valid[0]),
      .m_frm_ready    (frm_ready[0]),
      .m_frm_desc     (frm_desc[0+:`OMR_HD_W]),
      .m_frm_row      (frm_row[0+:ROW_AW]),
      .m_frm_err      (frm_err[0]),
      .m_frm_ip_csum  (frm_ip_csum[0+:16]),
      .m_frm_hdl      (),
      .m_sum_valid    (sum_valid[0]),
      .m_sum_ready    (sum_ready[0]),
      .m_sum_udp_csum (sum_udp_csum[0+:16]),
      .m_sum_crc      (sum_crc[0+:32]),
      .m_sum_raw_ip   (sum_raw_ip[0+:16]),
      .m_sum_raw_patch(sum_raw_patch[0+:4]),
      .frm_in_done    (),
      .frm_in_hdl     (),
      .ev_beat        ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  omr_txb_ing #(
      .DATA_W    (DATA_W),
      .PAYLOAD   (1),
      .ROW_AW    (ROW_AW),
      .ROW_BASE  (REQ_ROWS),
      .ROW_NUM   (RSP_ROWS),
      .PEND_DEPTH(PEND_PAY),
      .NH        (RSP_HANDLES),
      .QID_W     (QID_W)
  ) u_ing_rsp (
      .clk            (clk),
      .rst            (rst),
      .s_hd_valid     (s_rsphd_valid),
      .s_hd_ready     (s_rsphd_ready),
      .s_hd_desc      (s_rsphd_desc),
      .s_hd_hdl       (s_rsphd_hdl[SH_W-1:0]),
      .s_data_valid   (s_grsp_data_valid),
      .s_data_ready   (s_grsp_data_ready),
      .s_data         (s_grsp_data_data),
      .s_keep         (s_grsp_data_keep),
      .s_last         (s_grsp_data_last),
      .s_err          (s_grsp_data_err),
      .s_data_hdl     (s_grsp_data_hdl[SH_W-1:0]),
      .s_nxt_valid    (s_grsp_nxt_valid),
      .s_nxt_hdl      (s_grsp_nxt_hdl[SH_W-1:0]),
      .cfg_local_ip   (cfg_local_ip),
      .cfg_udp_port   (cfg_udp_port),
      .cfg_ttl        (cfg_ttl),
      .m_wr_valid     (rsp_wr_valid),
      .m_wr_ready     (rsp_wr_ready),
      .m_wr_addr      (rsp_wr_addr),
      .m_wr_data      (rsp_wr_data),
      .m_wr_mask      (rsp_wr_mask),
      .m_frm_valid    (frm_valid[1]),
      .m_frm_ready    (frm_ready[1]),
      .m_frm_desc     (frm_desc[`OMR_HD_W+:`OMR_HD_W]),
      .m_frm_row      (frm_row[ROW_AW+:ROW_AW]),
      .m_frm_err      (frm_err[1]),
      .m_frm_ip_csum  (frm_ip_csum[16+:16]),
      .m_frm_hdl      (rsp_frm_hdl),
      .m_sum_valid    (sum_valid[1]),
      .m_sum_ready    (sum_ready[1]),
      .m_sum_udp_csum (sum_udp_csum[16+:16]),
      .m_sum_crc      (sum_crc[32+:32]),
      .m_sum_raw_ip   (sum_raw_ip[16+:16]),
      .m_sum_raw_patch(sum_raw_patch[4+:4]),
      .frm_in_done    (rsp_in_done),
      .frm_in_hdl     (rsp_in_hdl),
      .ev_beat        (ev_rsp_in)
  );

  omr_txb_ing #(
      .DATA_W    (DATA_W),
      .PAYLOAD   (1),
      .ROW_AW    (ROW_AW),
      .ROW_BASE  (0),
      .ROW_NUM   (REQ_ROWS),
      .PEND_DEPTH(PEND_PAY),
      .RAW_SUM   (1),
      .NH        (REQ_HANDLES),
      .QID_W     (QID_W)
  ) u_ing_req (
      .clk            (clk),
      .rst            (rst),
      .s_hd_valid     (s_reqhd_valid),
      .s_hd_ready     (s_reqhd_ready),
      .s_hd_desc      (s_reqhd_desc),
      .s_hd_hdl       (s_reqhd_hdl[QH_W-1:0]),
      .s_data_valid   (s_greq_data_valid),
      .s_data_ready   (s_greq_data_ready),
      .s_data         (s_greq_data_data),
      .s_keep         (s_greq_data_keep),
      .s_last         (s_greq_data_last),
      .s_err          (s_greq_data_err),
      .s_data_hdl     (s_greq_data_hdl[QH_W-1:0]),
      .s_nxt_valid    (s_greq_nxt_valid),
      .s_nxt_hdl      (s_greq_nxt_hdl[QH_W-1:0]),
      .cfg_local_ip   (cfg_local_ip),
      .cfg_udp_port   (cfg_udp_port),
      .cfg_ttl        (cfg_ttl),
      .m_wr_valid     (req_wr_valid),
      .m_wr_ready     (req_wr_ready),
      .m_wr_addr      (req_wr_addr),
      .m_wr_data      (req_wr_data),
      .m_wr_mask      (req_wr_mask),
      .m_frm_valid    (frm_valid[2]),
      .m_frm_ready    (frm_ready[2]),
      .m_frm_desc     (frm_desc[2*`OMR_HD_W+:`OMR_HD_W]),
      .m_frm_row      (frm_row[2*ROW_AW+:ROW_AW]),
      .m_frm_err      (frm_err[2]),
      .m_frm_ip_csum  (frm_ip_csum[32+:16]),
      .m_frm_hdl      (req_frm_hdl),
      .m_sum_valid    (sum_valid[2]),
      .m_sum_ready    (sum_ready[2]),
      .m_sum_udp_csum (sum_udp_csum[32+:16]),
      .m_sum_crc      (sum_crc[64+:32]),
      .m_sum_raw_ip   (sum_raw_ip[32+:16]),
      .m_sum_raw_patch(sum_raw_patch[8+:4]),
      .frm_in_done    (req_in_done),
      .frm_in_hdl     (req_in_hdl),
      .ev_beat        (ev_req_in)
  );

  // The segmenter holds a signaled raw frame's CQE request until its frame has been read.
  always @(posedge clk) begin
    if (rst) begin
      m_reqin_done <= 1'b0;
    end else begin
      m_reqin_done <= req_in_done;
    end
  end

  // Class handles are zero-extended to the port width (one spare bit, so that no
  // replication is of width zero).
  wire [`OMR_TXH_W:0] req_in_hdl_x = {{(`OMR_TXH_W - QH_W + 1) {1'b0}}, req_in_hdl};
  wire [`OMR_TXH_W:0] req_frm_hdl_x = {{(`OMR_TXH_W - QH_W + 1) {1'b0}}, req_frm_hdl};
  wire [`OMR_TXH_W:0] rsp_frm_hdl_x = {{(`OMR_TXH_W - SH_W + 1) {1'b0}}, rsp_frm_hdl};

  always @(posedge clk) begin
    if (req_in_done) begin
      m_reqin_hdl <= req_in_hdl_x[`OMR_TXH_W-1:0];
    end
  end

  assign frm_hdl = {
    req_frm_hdl_x[`OMR_TXH_W-1:0], rsp_frm_hdl_x[`OMR_TXH_W-1:0], {`OMR_TXH_W{1'b0}}
  };

  // ------------------------------------------------------------------------------------------
  // Frame handles: one free list per payload class. A handle goes back with its frame's
  // credits (the frame's last row read, or the frame dropped).
  // ------------------------------------------------------------------------------------------
  wire [`OMR_TXH_W-1:0] cr_hdl;
  wire [      QH_W-1:0] reqhdl_idx;
  wire [      SH_W-1:0] rsphdl_idx;

  /* verilator lint_off PINCONNECTEMPTY */
  omr_free_list #(
      .DEPTH(REQ_HANDLES)
  ) u_req_hdl (
      .clk        (clk),
      .rst        (rst),
      .alloc_valid(m_reqhdl_valid),
      .alloc_ready(m_reqhdl_ready),
      .alloc_idx  (reqhdl_idx),
      .free_valid (m_reqcr_valid),
      .free_idx   (cr_hdl[QH_W-1:0]),
      .free_count (),
      .init_done  ()
  );

  omr_free_list #(
      .DEPTH(RSP_HANDLES)
  ) u_rsp_hdl (
      .clk        (clk),
      .rst        (rst),
      .alloc_valid(m_rsphdl_valid),
      .alloc_ready(m_rsphdl_ready),
      .alloc_idx  (rsphdl_idx),
      .free_valid (m_rspcr_valid),
      .free_idx   (cr_hdl[SH_W-1:0]),
      .free_count (),
      .init_done  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire [`OMR_TXH_W:0] reqhdl_x = {{(`OMR_TXH_W - QH_W + 1) {1'b0}}, reqhdl_idx};
  wire [`OMR_TXH_W:0] rsphdl_x = {{(`OMR_TXH_W - SH_W + 1) {1'b0}}, rsphdl_idx};

  assign m_reqhdl_hdl = reqhdl_x[`OMR_TXH_W-1:0];
  assign m_rsphdl_hdl = rsphdl_x[`OMR_TXH_W-1:0];

  /* verilator lint_off UNUSEDSIGNAL */
  // The spare extension bits; the handle bits above a class's handle count are zero.
  wire unused_hdl = ^{req_in_hdl_x, req_frm_hdl_x, rsp_frm_hdl_x, reqhdl_x, rsphdl_x,
      s_reqhd_hdl, s_rsphd_hdl, s_greq_data_hdl, s_grsp_data_hdl, cr_hdl, rsp_in_hdl,
      s_greq_nxt_hdl, s_grsp_nxt_hdl};
  /* verilator lint_on UNUSEDSIGNAL */

  // ------------------------------------------------------------------------------------------
  // Packet buffer: one single-port RAM of rows of two beats. Each payload stream writes at most
  // one row per two cycles and egress reads at most one row per two beats sent, so the port is
  // shared by priority: egress read, then response write, then request write.
  // ------------------------------------------------------------------------------------------
  wire rd_valid;
  wire [ROW_AW-1:0] rd_addr;
  wire [2*DATA_W-1:0] ram_rdata;
  reg ram_en;
  reg ram_we;
  reg [ROW_AW-1:0] ram_addr;
  reg [2*DATA_W-1:0] ram_wdata;
  reg [1:0] ram_wmask;

  assign rsp_wr_ready = !rd_valid;
  assign req_wr_ready = !rd_valid && !rsp_wr_valid;

  always @* begin
    ram_en    = rd_valid || rsp_wr_valid || req_wr_valid;
    ram_we    = !rd_valid;
    ram_addr  = rd_addr;
    ram_wdata = req_wr_data;
    ram_wmask = req_wr_mask;
    if (!rd_valid && rsp_wr_valid) begin
      ram_addr  = rsp_wr_addr;
      ram_wdata = rsp_wr_data;
      ram_wmask = rsp_wr_mask;
    end else if (!rd_valid) begin
      ram_addr = req_wr_addr;
    end
  end

  omr_ram_1rw #(
      .WIDTH(2 * DATA_W),
      .DEPTH(TOTAL_ROWS),
      .LANES(2)
  ) u_buf (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .wmask(ram_wmask),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // ------------------------------------------------------------------------------------------
  // Egress and the TX asynchronous FIFO.
  // ------------------------------------------------------------------------------------------
  wire              tx_valid;
  wire              tx_ready;
  wire [DATA_W-1:0] tx_data;
  wire [KEEP_W-1:0] tx_keep;
  wire              tx_last;
  wire [       2:0] ev_frame;
  wire [       2:0] ev_beat;
  wire              ev_drop;
  wire              ev_idle;
  wire              ev_stall;

  omr_txb_egr #(
      .DATA_W   (DATA_W),
      .QID_W    (QID_W),
      .ROW_AW   (ROW_AW),
      .REQ_BASE (0),
      .REQ_ROWS (REQ_ROWS),
      .RSP_BASE (REQ_ROWS),
      .RSP_ROWS (RSP_ROWS),
      .ROW_DEPTH(4)
  ) u_egr (
      .clk            (clk),
      .rst            (rst),
      .s_frm_valid    (frm_valid),
      .s_frm_ready    (frm_ready),
      .s_frm_desc     (frm_desc),
      .s_frm_row      (frm_row),
      .s_frm_err      (frm_err),
      .s_frm_hdl      (frm_hdl),
      .s_frm_ip_csum  (frm_ip_csum),
      .s_sum_valid    (sum_valid),
      .s_sum_ready    (sum_ready),
      .s_sum_udp_csum (sum_udp_csum),
      .s_sum_crc      (sum_crc),
      .s_sum_raw_ip   (sum_raw_ip),
      .s_sum_raw_patch(sum_raw_patch),
      .cfg_local_mac  (cfg_local_mac),
      .cfg_local_ip   (cfg_local_ip),
      .cfg_udp_port   (cfg_udp_port),
      .cfg_ttl        (cfg_ttl),
      .m_rd_valid     (rd_valid),
      .m_rd_addr      (rd_addr),
      .s_rd_data      (ram_rdata),
      .m_tx_valid     (tx_valid),
      .m_tx_ready     (tx_ready),
      .m_tx_data      (tx_data),
      .m_tx_keep      (tx_keep),
      .m_tx_last      (tx_last),
      .m_reqcr_valid  (m_reqcr_valid),
      .m_reqcr_amt    (m_reqcr_amt),
      .m_rspcr_valid  (m_rspcr_valid),
      .m_rspcr_amt    (m_rspcr_amt),
      .m_cr_hdl       (cr_hdl),
      .m_err_valid    (m_err_valid),
      .m_err_ready    (m_err_ready),
      .m_err_qid      (m_err_qid),
      .m_err_code     (m_err_code),
      .ev_frame       (ev_frame),
      .ev_beat        (ev_beat),
      .ev_drop        (ev_drop),
      .ev_idle        (ev_idle),
      .ev_stall       (ev_stall),
      .m_trc_valid    (m_trc_valid),
      .m_trc_desc     (m_trc_desc)
  );

  wire [TXF_W-1:0] txf_data;
  wire             txf_overflow;

  // Cut-through (COMMIT = 0): beats cross to mac_clk as they are written. The MAC side never
  // underruns because the egress writes a frame's beats on consecutive core_clk cycles while
  // s_ready is high (a frame is eligible only when all its payload is in the packet buffer,
  // and omr_txb_beat starts a frame only with its first payload row and its sums at hand, the
  // rows being read faster than beats use them), and the writer (400 MHz) is faster than the reader
  // (312.5 MHz): with the Gray pointer's fixed synchronizer latency, beat k is visible on
  // mac_clk no later than the cycle in which the reader, having taken beat 0, wants it. A
  // pause of the writer happens only on s_ready low, when the FIFO is nearly full. The FIFO
  // takes every valid beat at COMMIT = 0, so a beat is offered only with s_ready (room for a
  // non-last beat): nothing is dropped and the egress sees a valid/ready channel. A core_clk
  // reset inside a frame ends it on the MAC side with an abort beat (tuser), as the reset
  // framing rules allow (Architecture, Top level, clocks and resets).
  wire             txf_valid;
  assign txf_valid = tx_valid && tx_ready;

  omr_async_fifo #(
      .WIDTH(TXF_W),
      .DEPTH(TXF_DEPTH),
      .COMMIT(0),
      .WR_RST_FRAMING(1)
  ) u_txf (
      .wr_clk     (clk),
      .wr_rst     (rst),
      .s_valid    (txf_valid),
      .s_ready    (tx_ready),
      .s_data     ({tx_keep, tx_data}),
      .s_last     (tx_last),
      .rd_clk     (mac_clk),
      .rd_rst     (mac_rst),
      .m_valid    (m_axis_tx_tvalid),
      .m_ready    (m_axis_tx_tready),
      .m_data     (txf_data),
      .m_last     (m_axis_tx_tlast),
      .m_abort    (m_axis_tx_tuser),
      .wr_overflow(txf_overflow)
  );

  assign m_axis_tx_tdata = txf_data[DATA_W-1:0];
  assign m_axis_tx_tkeep = txf_data[DATA_W+:KEEP_W];

  /* verilator lint_off UNUSEDSIGNAL */
  // Beats are written only with s_ready, so the FIFO never overflows; the checker asserts it.
  wire unused_txf;
  assign unused_txf = &{1'b0, txf_overflow};
  // Read-response completion needs no ingress progress (responses complete at the requester).
  wire unused_rsp_in;
  assign unused_rsp_in = &{1'b0, rsp_in_done};
  /* verilator lint_on UNUSEDSIGNAL */

  // ------------------------------------------------------------------------------------------
  // Events.
  // ------------------------------------------------------------------------------------------
  reg [`OMR_EV_W-1:0] ev;
  reg [`OMR_EV_W-1:0] ev_reg;
  always @* begin
    ev               = {`OMR_EV_W{1'b0}};
    ev[EV_ACK_FRAME] = ev_frame[0];
    ev[EV_RSP_FRAME] = ev_frame[1];
    ev[EV_REQ_FRAME] = ev_frame[2];
    ev[EV_ACK_BEAT]  = ev_beat[0];
    ev[EV_RSP_BEAT]  = ev_beat[1];
    ev[EV_REQ_BEAT]  = ev_beat[2];
    ev[EV_DROP]      = ev_drop;
    ev[EV_IDLE]      = ev_idle;
    ev[EV_STALL]     = ev_stall;
    ev[EV_REQ_IN]    = ev_req_in;
    ev[EV_RSP_IN]    = ev_rsp_in;
  end

  always @(posedge clk) begin
    if (rst) begin
      ev_reg <= {`OMR_EV_W{1'b0}};
    end else begin
      ev_reg <= ev;
    end
  end

  assign ev_pulse = ev_reg;

endmodule
