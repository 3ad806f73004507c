// omr_txb_egr: TX frame builder egress: whole-frame arbitration, buffer reads, credits, errors.
// Function: picks finished frames by class, ACK first, then read responses, then requests,
//   one whole frame at a time; computes the frame's beat counts, CRC position and credit
//   amount; queues a beat job for the beat generator and a read job for the read issuer. A
//   frame is picked once its payload is in the buffer; its CRC and checksums (s_sum_*, per
//   class in frame order) go straight to the beat generator, which waits for them at the
//   frame's first beat while the frame's first row is read. The
//   read issuer reads the frame's rows from the buffer into the row FIFO and returns the
//   frame's credits when its last row is read. A frame with a gather error is not sent: its
//   rows are skipped, its credits returned and (qid, OMR_ERR_AXI_GATHER) reported on m_err.
// Latency: class head to beat job 2 cycles; beat job to first beat 2 cycles (omr_txb_beat),
//   or one cycle after the frame's sums arrive, if later.
// Handshakes: s_frm_* valid/ready per class; m_rd_valid is always granted, with the row on
//   s_rd_data one cycle later; m_tx_* and m_err_* valid/ready; m_*cr_* pulses without ready.
`include "omr_defs.vh"

module omr_txb_egr #(
    parameter DATA_W    = 512,  // beat width
    parameter QID_W     = 15,   // queue index width
    parameter ROW_AW    = 8,    // buffer row address width
    parameter REQ_BASE  = 0,    // request ring: first row
    parameter REQ_ROWS  = 192,  // request ring: rows
    parameter RSP_BASE  = 192,  // response ring: first row
    parameter RSP_ROWS  = 64,   // response ring: rows
    parameter ROW_DEPTH = 4     // row FIFO entries
) (
    input  wire                    clk,              // core clock
    input  wire                    rst,              // synchronous reset, active high
    // finished frames, class c at [c]: 0 ACK, 1 read response, 2 request
    input  wire [             2:0] s_frm_valid,      // class head valid
    output wire [             2:0] s_frm_ready,      // class head taken
    input  wire [ 3*`OMR_HD_W-1:0] s_frm_desc,       // descriptors
    input  wire [    3*ROW_AW-1:0] s_frm_row,        // first rows
    input  wire [             2:0] s_frm_err,        // gather errors
    input  wire [3*`OMR_TXH_W-1:0] s_frm_hdl,        // frame handles (payload classes)
    input  wire [            47:0] s_frm_ip_csum,    // IPv4 checksums
    // finished frames' sums, class c at [c], in frame order (none for a dropped frame)
    input  wire [             2:0] s_sum_valid,      // class's next sums valid
    output wire [             2:0] s_sum_ready,      // sums taken (at the frame's first beat)
    input  wire [            47:0] s_sum_udp_csum,   // UDP (raw: L4) checksums
    input  wire [            95:0] s_sum_crc,        // CRC trailers
    input  wire [            47:0] s_sum_raw_ip,     // raw frames' IPv4 header checksums
    input  wire [            11:0] s_sum_raw_patch,  // raw frames' patch bits
    // configuration
    input  wire [            47:0] cfg_local_mac,    // Ethernet source address
    input  wire [            31:0] cfg_local_ip,     // IPv4 source address
    input  wire [            15:0] cfg_udp_port,     // UDP destination port
    input  wire [             7:0] cfg_ttl,          // IPv4 time to live
    // buffer row reads
    output wire                    m_rd_valid,       // row read (always granted)
    output wire [      ROW_AW-1:0] m_rd_addr,        // row address
    input  wire [    2*DATA_W-1:0] s_rd_data,        // row, one cycle after the read
    // frame beats to the TX asynchronous FIFO
    output wire                    m_tx_valid,       // beat valid
    input  wire                    m_tx_ready,       // beat taken
    output wire [      DATA_W-1:0] m_tx_data,        // beat data, byte 0 in lane 0
    output wire [    DATA_W/8-1:0] m_tx_keep,        // byte enables
    output wire                    m_tx_last,        // last beat of the frame
    // credits back to the senders (64-byte blocks)
    output wire                    m_reqcr_valid,    // request credits returned (pulse)
    output wire [             9:0] m_reqcr_amt,      // blocks returned
    output wire                    m_rspcr_valid,    // response credits returned (pulse)
    output wire [             9:0] m_rspcr_amt,      // blocks returned
    output wire [  `OMR_TXH_W-1:0] m_cr_hdl,         // the frame's handle, with either pulse
    // gather errors to the error controller
    output wire                    m_err_valid,      // error report
    input  wire                    m_err_ready,      // report taken
    output wire [       QID_W-1:0] m_err_qid,        // queue of the dropped frame
    output wire [  `OMR_ERR_W-1:0] m_err_code,       // OMR_ERR_AXI_GATHER
    // events (pulses)
    output wire [             2:0] ev_frame,         // frame sent, per class
    output wire [             2:0] ev_beat,          // beat sent, per class
    output wire                    ev_drop,          // frame dropped for a gather error
    output wire                    ev_idle,          // no beat while work was pending
    output wire                    ev_stall,         // beat ready but the TX FIFO was full
    // frames in the order they go on the wire (trace tap), class c at [c] (pulse)
    output wire [             2:0] m_trc_valid,      // a frame's beat job queued (not dropped)
    output wire [   `OMR_HD_W-1:0] m_trc_desc        // its descriptor
);

  localparam KEEP_W = DATA_W / 8;
  localparam LOG2K = $clog2(KEEP_W);
  localparam LEN_W = `OMR_FLEN_W;
  localparam HD_W = `OMR_HD_W;
  localparam CNT_W = LEN_W + 1 - LOG2K;
  localparam RCNT_W = LEN_W - LOG2K;
  localparam CR_W = 10;
  localparam [1:0] CLS_ACK = 2'd0;
  localparam [1:0] CLS_RSP = 2'd1;
  localparam [1:0] CLS_REQ = 2'd2;
  // Header bytes before the payload: Ethernet, IPv4, UDP and transport header, and with the
  // 802.1Q tag; the CRC trailer follows the payload.
  localparam [LEN_W:0] HDR_LEN = `OMR_HDRS_LEN;
  localparam [LEN_W:0] HDR_LEN_VLAN = `OMR_HDRS_LEN + `OMR_VLAN_LEN;
  localparam [LEN_W:0] CRC_LEN = `OMR_CRC_LEN;
  // Credit blocks per frame, as the senders take them: ceil((74 + 4 + 4 + payload) / 64).
  localparam [LEN_W:0] CR_ROUND = `OMR_HDRS_LEN + `OMR_VLAN_LEN + `OMR_CRC_LEN + 63;
  localparam [LEN_W:0] IP_TOT_CONST = `OMR_IP_HDR_LEN + `OMR_UDP_HDR_LEN + `OMR_TH_LEN + 4;
  localparam [LEN_W:0] UDP_LEN_CONST = `OMR_UDP_HDR_LEN + `OMR_TH_LEN + 4;
  localparam BEAT_ROUND_I = KEEP_W - 1;
  localparam ROW_ROUND_I = 2 * KEEP_W - 1;
  localparam [LEN_W:0] BEAT_ROUND = BEAT_ROUND_I[LEN_W:0];
  localparam [LEN_W:0] ROW_ROUND = ROW_ROUND_I[LEN_W:0];
  localparam RJ_W = 1 + `OMR_TXH_W + ROW_AW + RCNT_W + CR_W;
  localparam BJ_W = HD_W + 16 + 16 + 16 + 3 * CNT_W + LOG2K + LOG2K + 2;
  localparam RC_W = $clog2(ROW_DEPTH + 1);
  localparam REQ_LAST_I = REQ_BASE + REQ_ROWS - 1;
  localparam RSP_LAST_I = RSP_BASE + RSP_ROWS - 1;

  generate
    if (ROW_DEPTH < 2) begin : g_bad_row_depth
      $error("omr_txb_egr: ROW_DEPTH must be at least 2");
    end
    if (QID_W < 1 || QID_W > `OMR_QIDF_W) begin : g_bad_qid_w
      $error("omr_txb_egr: QID_W must be 1 to 16");
    end
  endgenerate

  // ------------------------------------------------------------------------------------------
  // Whole-frame arbitration: fixed priority ACK > read response > request. The chosen head is
  // moved to stage S1 when S1 is free.
  // ------------------------------------------------------------------------------------------
  wire [2:0] grant;
  wire       s1_free;
  wire       s1_adv;

  assign grant = s_frm_valid[0] ? 3'b001 : s_frm_valid[1] ? 3'b010 : s_frm_valid[2] ? 3'b100 :
      3'b000;
  assign s_frm_ready = grant & {3{s1_free}};

  reg                  s1_valid_reg;
  reg [           1:0] s1_cls_reg;
  reg [      HD_W-1:0] s1_desc_reg;
  reg [`OMR_TXH_W-1:0] s1_hdl_reg;
  reg [    ROW_AW-1:0] s1_row_reg;
  reg                  s1_err_reg;
  reg [          15:0] s1_ip_csum_reg;
  reg [           1:0] pick_cls;

  always @* begin
    pick_cls = CLS_REQ;
    if (grant[0]) begin
      pick_cls = CLS_ACK;
    end else if (grant[1]) begin
      pick_cls = CLS_RSP;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
    end else if (s1_free) begin
      s1_valid_reg <= (grant != 3'b000);
    end
  end

  always @(posedge clk) begin
    if (s1_free && (grant != 3'b000)) begin
      s1_cls_reg     <= pick_cls;
      s1_desc_reg    <= s_frm_desc[pick_cls*HD_W+:HD_W];
      s1_hdl_reg     <= s_frm_hdl[pick_cls*`OMR_TXH_W+:`OMR_TXH_W];
      s1_row_reg     <= s_frm_row[pick_cls*ROW_AW+:ROW_AW];
      s1_err_reg     <= s_frm_err[pick_cls];
      s1_ip_csum_reg <= s_frm_ip_csum[pick_cls*16+:16];
    end
  end

  // ------------------------------------------------------------------------------------------
  // S1 setup: every count is the payload length plus a constant chosen by the frame type.
  // ------------------------------------------------------------------------------------------
  wire [ LEN_W-1:0] s1_len;
  wire              s1_raw;
  wire              s1_vlan;
  wire [   LEN_W:0] s1_hdr_len;
  wire [   LEN_W:0] s1_hl;
  /* verilator lint_off UNUSEDSIGNAL */
  // Round-up sums: the low bits are dropped by the shift that divides them.
  wire [   LEN_W:0] s1_total_round;
  wire [   LEN_W:0] s1_total_low;
  wire [   LEN_W:0] s1_pay_round;
  wire [   LEN_W:0] s1_row_round;
  wire [   LEN_W:0] s1_cr_round;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [      15:0] s1_ip_tot;
  wire [      15:0] s1_udp_len;
  wire [ CNT_W-1:0] s1_nb;
  wire [ CNT_W-1:0] s1_pb;
  wire [ CNT_W-1:0] s1_jc;
  wire [ LOG2K-1:0] s1_crc_lane;
  wire [ LOG2K-1:0] s1_last_cnt;
  wire [RCNT_W-1:0] s1_rows;
  wire [  CR_W-1:0] s1_amt;
  wire              s1_pays;

  assign s1_len = s1_desc_reg[`OMR_HD_PAYLEN+:LEN_W];
  assign s1_raw = s1_desc_reg[`OMR_HD_RAW];
  assign s1_vlan = s1_desc_reg[`OMR_HD_VLAN];
  assign s1_hdr_len = s1_raw ? {(LEN_W + 1) {1'b0}} : s1_vlan ? HDR_LEN_VLAN : HDR_LEN;
  // Header plus payload: the CRC trailer's first byte position.
  assign s1_hl = {1'b0, s1_len} + s1_hdr_len;
  // Frame length rounded up to beats, and its low bits for the last beat's byte count.
  assign s1_total_round = {1'b0, s1_len} +
      (s1_raw ? BEAT_ROUND : (s1_hdr_len + CRC_LEN + BEAT_ROUND));
  assign s1_total_low = {1'b0, s1_len} + (s1_raw ? {(LEN_W + 1) {1'b0}} : (s1_hdr_len + CRC_LEN));
  assign s1_pay_round = {1'b0, s1_len} + BEAT_ROUND;
  assign s1_row_round = {1'b0, s1_len} + ROW_ROUND;
  assign s1_cr_round = {1'b0, s1_len} + CR_ROUND;
  assign s1_ip_tot = {{(16 - LEN_W) {1'b0}}, s1_len} + {{(15 - LEN_W) {1'b0}}, IP_TOT_CONST};
  assign s1_udp_len = {{(16 - LEN_W) {1'b0}}, s1_len} + {{(15 - LEN_W) {1'b0}}, UDP_LEN_CONST};
  assign s1_nb = s1_total_round[LEN_W:LOG2K];
  assign s1_pb = s1_pay_round[LEN_W:LOG2K];
  assign s1_jc = s1_hl[LEN_W:LOG2K];
  assign s1_crc_lane = s1_hl[LOG2K-1:0];
  assign s1_last_cnt = s1_total_low[LOG2K-1:0];
  assign s1_rows = s1_row_round[LEN_W:LOG2K+1];
  assign s1_amt = {{(CR_W - (LEN_W + 1 - 6)) {1'b0}}, s1_cr_round[LEN_W:6]};
  assign s1_pays = (s1_cls_reg != CLS_ACK);

  wire bq_s_ready;
  wire rq_s_ready;
  wire eq_s_ready;

  // S1 moves on only when every queue it may write has room; the queues' ready flags are
  // registers, so this does not depend on the consumers combinationally.
  assign s1_adv  = s1_valid_reg && bq_s_ready && rq_s_ready && eq_s_ready;
  assign s1_free = !s1_valid_reg || s1_adv;

  // ------------------------------------------------------------------------------------------
  // Job queues.
  // ------------------------------------------------------------------------------------------
  wire            bq_valid;
  wire            bq_ready;
  wire [BJ_W-1:0] bq_data;
  wire            rq_valid;
  wire            rq_ready;
  wire [RJ_W-1:0] rq_data;
  wire [     1:0] beatq_count;
  wire [     2:0] readq_count;
  wire [     1:0] errq_count;

  omr_sync_fifo #(
      .WIDTH(BJ_W),
      .DEPTH(2)
  ) u_beatq (
      .clk(clk),
      .rst(rst),
      .s_valid(s1_adv && !s1_err_reg),
      .s_ready(bq_s_ready),
      .s_data({
        s1_cls_reg,
        s1_last_cnt,
        s1_crc_lane,
        s1_jc,
        s1_pb,
        s1_nb,
        s1_udp_len,
        s1_ip_tot,
        s1_ip_csum_reg,
        s1_desc_reg
      }),
      .m_valid(bq_valid),
      .m_ready(bq_ready),
      .m_data(bq_data),
      .count(beatq_count)
  );

  omr_sync_fifo #(
      .WIDTH(RJ_W),
      .DEPTH(4)
  ) u_readq (
      .clk(clk),
      .rst(rst),
      .s_valid(s1_adv && s1_pays),
      .s_ready(rq_s_ready),
      .s_data({
        s1_cls_reg == CLS_REQ, s1_hdl_reg, s1_row_reg, s1_err_reg ? {RCNT_W{1'b0}} : s1_rows, s1_amt
      }),
      .m_valid(rq_valid),
      .m_ready(rq_ready),
      .m_data(rq_data),
      .count(readq_count)
  );

  omr_sync_fifo #(
      .WIDTH(QID_W + `OMR_ERR_W),
      .DEPTH(2)
  ) u_errq (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s1_adv && s1_err_reg),
      .s_ready(eq_s_ready),
      .s_data ({s1_desc_reg[`OMR_HD_QID+:QID_W], `OMR_ERR_AXI_GATHER}),
      .m_valid(m_err_valid),
      .m_ready(m_err_ready),
      .m_data ({m_err_qid, m_err_code}),
      .count  (errq_count)
  );

  assign ev_drop = s1_adv && s1_err_reg;

  // Beat jobs are served in queue order, one whole frame at a time, so the order of their pushes
  // is the order of the frames on the wire (a frame paired by handle can leave before an older
  // header of its class).
  assign m_trc_valid = {3{s1_adv && !s1_err_reg}} & {
    s1_cls_reg == CLS_REQ, s1_cls_reg == CLS_RSP, s1_cls_reg == CLS_ACK
  };
  assign m_trc_desc = s1_desc_reg;

  // ------------------------------------------------------------------------------------------
  // Read issuer: one row read per cycle while the row FIFO has room for it. Credits of a frame
  // are returned when its last row read is issued (or at once for a frame without rows or one
  // dropped): later writes of that class reach the freed rows only after this read.
  // ------------------------------------------------------------------------------------------
  reg                   rj_active_reg;
  reg                   rj_active_next;
  reg                   rj_req_reg;
  reg  [    ROW_AW-1:0] rj_addr_reg;
  reg  [    ROW_AW-1:0] rj_addr_next;
  reg  [    RCNT_W-1:0] rj_left_reg;
  reg  [    RCNT_W-1:0] rj_left_next;
  reg  [      CR_W-1:0] rj_amt_reg;
  reg  [`OMR_TXH_W-1:0] rj_hdl_reg;
  reg  [      RC_W-1:0] row_cred_reg;
  reg  [      RC_W-1:0] row_cred_next;
  reg                   rd_pending_reg;

  wire                  rj_issue;
  wire                  rj_finish;
  wire                  rj_load;
  wire                  row_pop;
  wire                  rf_s_ready;

  assign rj_issue  = rj_active_reg && (rj_left_reg != {RCNT_W{1'b0}}) &&
      (row_cred_reg != {RC_W{1'b0}});
  assign rj_finish = rj_active_reg && ((rj_left_reg == {RCNT_W{1'b0}}) ||
                                       ((rj_left_reg == {{(RCNT_W - 1) {1'b0}}, 1'b1}) &&
                                        rj_issue));
  assign rj_load = rq_valid && (!rj_active_reg || rj_finish);
  assign rq_ready = rj_load;

  always @* begin
    rj_active_next = rj_active_reg;
    if (rj_load) begin
      rj_active_next = 1'b1;
    end else if (rj_finish) begin
      rj_active_next = 1'b0;
    end
  end

  // Ring wrap of the read address, per class.
  always @* begin
    rj_addr_next = rj_addr_reg;
    rj_left_next = rj_left_reg;
    if (rj_load) begin
      rj_addr_next = rq_data[CR_W+RCNT_W+:ROW_AW];
      rj_left_next = rq_data[CR_W+:RCNT_W];
    end else if (rj_issue) begin
      rj_left_next = rj_left_reg - 1'b1;
      if (rj_req_reg) begin
        rj_addr_next = (rj_addr_reg == REQ_LAST_I[ROW_AW-1:0]) ? REQ_BASE[ROW_AW-1:0] :
            rj_addr_reg + 1'b1;
      end else begin
        rj_addr_next = (rj_addr_reg == RSP_LAST_I[ROW_AW-1:0]) ? RSP_BASE[ROW_AW-1:0] :
            rj_addr_reg + 1'b1;
      end
    end
  end

  // Row FIFO credits: entries free minus reads in flight.
  always @* begin
    row_cred_next = row_cred_reg;
    if (rj_issue && !row_pop) begin
      row_cred_next = row_cred_reg - 1'b1;
    end else if (row_pop && !rj_issue) begin
      row_cred_next = row_cred_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      rj_active_reg  <= 1'b0;
      row_cred_reg   <= ROW_DEPTH[RC_W-1:0];
      rd_pending_reg <= 1'b0;
    end else begin
      rj_active_reg  <= rj_active_next;
      row_cred_reg   <= row_cred_next;
      rd_pending_reg <= rj_issue;
    end
  end

  always @(posedge clk) begin
    if (rj_load || rj_issue) begin
      rj_addr_reg <= rj_addr_next;
      rj_left_reg <= rj_left_next;
    end
  end

  always @(posedge clk) begin
    if (rj_load) begin
      rj_req_reg <= rq_data[RJ_W-1];
      rj_hdl_reg <= rq_data[RJ_W-2-:`OMR_TXH_W];
      rj_amt_reg <= rq_data[CR_W-1:0];
    end
  end

  assign m_rd_valid    = rj_issue;
  assign m_rd_addr     = rj_addr_reg;
  assign m_reqcr_valid = rj_finish && rj_req_reg;
  assign m_rspcr_valid = rj_finish && !rj_req_reg;
  assign m_reqcr_amt   = rj_amt_reg;
  assign m_rspcr_amt   = rj_amt_reg;
  // The frame's handle goes back to its class's free list with the credits.
  assign m_cr_hdl      = rj_hdl_reg;

  // ------------------------------------------------------------------------------------------
  // Row FIFO: rows of sent frames, in frame order.
  // ------------------------------------------------------------------------------------------
  wire                rf_valid;
  wire [2*DATA_W-1:0] rf_data;
  wire [    RC_W-1:0] rowq_count;

  // The row FIFO keeps its entries in a register-file macro (Architecture, Timing, Area: above
  // 512 bits), with the timing of the flop FIFO (SYNC_TIMING); a FIFO under four rows stays in
  // flops (omr_ram_fifo needs four).
  generate
    if (ROW_DEPTH >= 4 && 2 * DATA_W * ROW_DEPTH > 512) begin : g_rowq_ram
      omr_ram_fifo #(
          .WIDTH        (2 * DATA_W),
          .DEPTH        (ROW_DEPTH),
          .RAM_HOLD     (0),
          .SYNC_TIMING  (1),
          .FLOP_MAX_BITS(512)
      ) u_rowq (
          .clk    (clk),
          .rst    (rst),
          .s_valid(rd_pending_reg),
          .s_ready(rf_s_ready),
          .s_data (s_rd_data),
          .m_valid(rf_valid),
          .m_ready(row_pop),
          .m_data (rf_data),
          .count  (rowq_count)
      );
    end else begin : g_rowq_flop
      omr_sync_fifo #(
          .WIDTH(2 * DATA_W),
          .DEPTH(ROW_DEPTH)
      ) u_rowq (
          .clk    (clk),
          .rst    (rst),
          .s_valid(rd_pending_reg),
          .s_ready(rf_s_ready),
          .s_data (s_rd_data),
          .m_valid(rf_valid),
          .m_ready(row_pop),
          .m_data (rf_data),
          .count  (rowq_count)
      );
    end
  endgenerate

  /* verilator lint_off UNUSEDSIGNAL */
  // The row FIFO is written only against a credit, so it is always ready when written; the
  // bound checker asserts it. The job queues are gated by their registered ready flags, so
  // no count is needed.
  wire unused_rf;
  assign unused_rf = &{1'b0, rf_s_ready, rowq_count, beatq_count, readq_count, errq_count};
  /* verilator lint_on UNUSEDSIGNAL */

  // ------------------------------------------------------------------------------------------
  // Beat generator.
  // ------------------------------------------------------------------------------------------
  omr_txb_beat #(
      .DATA_W(DATA_W),
      .CNT_W (CNT_W),
      .JOB_W (BJ_W)
  ) u_beat (
      .clk          (clk),
      .rst          (rst),
      .s_job_valid  (bq_valid),
      .s_job_ready  (bq_ready),
      .s_job_data   (bq_data),
      .s_row_valid  (rf_valid),
      .s_row_ready  (row_pop),
      .s_row_data   (rf_data),
      .s_sum_valid  (s_sum_valid),
      .s_sum_ready  (s_sum_ready),
      .s_sum_csum   (s_sum_udp_csum),
      .s_sum_crc    (s_sum_crc),
      .s_sum_raw_ip (s_sum_raw_ip),
      .s_sum_patch  (s_sum_raw_patch),
      .cfg_local_mac(cfg_local_mac),
      .cfg_local_ip (cfg_local_ip),
      .cfg_udp_port (cfg_udp_port),
      .cfg_ttl      (cfg_ttl),
      .m_valid      (m_tx_valid),
      .m_ready      (m_tx_ready),
      .m_data       (m_tx_data),
      .m_keep       (m_tx_keep),
      .m_last       (m_tx_last),
      .ev_frame     (ev_frame),
      .ev_beat      (ev_beat),
      .ev_idle      (ev_idle),
      .ev_stall     (ev_stall)
  );

endmodule
