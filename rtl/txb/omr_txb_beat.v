// omr_txb_beat: TX frame builder beat generator.
// Function: turns beat jobs (one per frame, from omr_txb_egr) and buffer rows into frame
//   beats. A transport frame is the Ethernet II header (with the 802.1Q tag if asked), IPv4
//   and UDP headers and the transport header (74 or 78 bytes, built here from the job and the
//   configuration), then the payload shifted by the header length modulo the beat width
//   (10 or 14 bytes), then the CRC-32 trailer, least significant byte first, then nothing: the
//   bytes past the end are zero with tkeep low. A raw frame is its payload, unshifted, with
//   the IPv4 header and UDP or TCP checksums the ingress computed written in place when its
//   frame's patch bits ask (at offsets 24 or 28, and 40, 44, 50 or 54). A frame's CRC and
//   checksums arrive apart from its job, on s_sum_* of its class; the UDP checksum field (and
//   a raw frame's patch) is written over the header as the beats leave.
// Latency: job to first beat one cycle, or once the frame's first payload row and its sums
//   are available (the sums are used combinationally in the first beat); then one beat per
//   cycle while the output is ready (rows are ahead of the beats), with no idle cycle between
//   back-to-back frames.
// Handshakes: s_job_*, s_row_* and s_sum_* valid/ready (a row is popped when its last beat is
//   used, a class's sums with the frame's first beat); m_* valid/ready from an output skid
//   buffer (registered valid and data).
`include "omr_defs.vh"

module omr_txb_beat #(
    parameter DATA_W = 512,  // beat width
    parameter CNT_W  = 8,    // beat counter width
    parameter JOB_W  = 950   // beat job width, as laid out by omr_txb_egr
) (
    input  wire                clk,            // core clock
    input  wire                rst,            // synchronous reset, active high
    // beat jobs (layout: see omr_txb_egr's beat queue)
    input  wire                s_job_valid,    // job offered
    output wire                s_job_ready,    // job taken at frame start
    input  wire [   JOB_W-1:0] s_job_data,     // job
    // payload rows
    input  wire                s_row_valid,    // row offered
    output wire                s_row_ready,    // row used up
    input  wire [2*DATA_W-1:0] s_row_data,     // row: beat 2r in the low half
    // frame sums per class (c at [c]), in each class's frame order
    input  wire [         2:0] s_sum_valid,    // class's next frame sums valid
    output wire [         2:0] s_sum_ready,    // sums taken at the frame's first beat
    input  wire [        47:0] s_sum_csum,     // UDP checksum (raw frames: L4 checksum)
    input  wire [        95:0] s_sum_crc,      // CRC-32 trailer value
    input  wire [        47:0] s_sum_raw_ip,   // raw frames: IPv4 header checksum
    input  wire [        11:0] s_sum_patch,    // raw frames: tagged, TCP, write L4, write IPv4
    // configuration
    input  wire [        47:0] cfg_local_mac,  // Ethernet source address
    input  wire [        31:0] cfg_local_ip,   // IPv4 source address
    input  wire [        15:0] cfg_udp_port,   // UDP destination port
    input  wire [         7:0] cfg_ttl,        // IPv4 time to live
    // frame beats
    output wire                m_valid,        // beat valid (registered)
    input  wire                m_ready,        // beat taken
    output wire [  DATA_W-1:0] m_data,         // beat data, byte 0 in lane 0
    output wire [DATA_W/8-1:0] m_keep,         // byte enables
    output wire                m_last,         // last beat of the frame
    // events (pulses)
    output wire [         2:0] ev_frame,       // frame's last beat sent, per class
    output wire [         2:0] ev_beat,        // beat sent, per class
    output wire                ev_idle,        // no beat although a frame is pending
    output wire                ev_stall        // beat ready but the output was not
);

  localparam KEEP_W = DATA_W / 8;
  localparam LOG2K = $clog2(KEEP_W);
  localparam HD_W = `OMR_HD_W;
  localparam BJ_W = HD_W + 16 + 16 + 16 + 3 * CNT_W + LOG2K + LOG2K + 2;
  // The first 64 header bytes fill HB whole beats; the remaining 10 or 14 header bytes (the
  // shift of the payload) start the next beat. 64 is a multiple of the beat width at 128 and
  // 512 bits, and 78 - 64 is less than one beat.
  localparam HB = 64 / KEEP_W;
  localparam HBW = (HB > 1) ? $clog2(HB) : 1;
  localparam TAIL_B = `OMR_HDRS_LEN + `OMR_VLAN_LEN - 64;
  localparam S_PLAIN = `OMR_HDRS_LEN - 64;
  localparam S_VLAN = `OMR_HDRS_LEN + `OMR_VLAN_LEN - 64;
  localparam HDR_BYTES = `OMR_HDRS_LEN + `OMR_VLAN_LEN;
  localparam OVL_B = KEEP_W + 3;
  localparam OUT_W = DATA_W + KEEP_W + 1;

  generate
    if (DATA_W != 128 && DATA_W != 512) begin : g_bad_data_w
      $error("omr_txb_beat: DATA_W must be 128 or 512");
    end
    if (CNT_W < 8) begin : g_bad_cnt_w
      $error("omr_txb_beat: CNT_W must be at least 8");
    end
    if (JOB_W != BJ_W) begin : g_bad_job_w
      $error("omr_txb_beat: JOB_W does not match the beat job layout");
    end
  endgenerate

  // ------------------------------------------------------------------------------------------
  // Job fields.
  // ------------------------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  // The payload length and queue are used before this stage (counts, errors), not here.
  wire [     HD_W-1:0] j_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [         15:0] j_ip_csum;
  wire [         15:0] j_ip_tot;
  wire [         15:0] j_udp_len;
  wire [    CNT_W-1:0] j_nb;
  wire [    CNT_W-1:0] j_pb;
  wire [    CNT_W-1:0] j_jc;
  wire [    LOG2K-1:0] j_crc_lane;
  wire [    LOG2K-1:0] j_last_cnt;
  wire [          1:0] j_cls;
  wire [`OMR_TH_W-1:0] j_th;
  wire [         47:0] j_dmac;
  wire [         31:0] j_dip;
  wire [         15:0] j_sport;
  wire [          7:0] j_tos;
  wire [         15:0] j_vtci;
  wire                 j_vlan;
  wire                 j_raw;

  assign j_desc     = s_job_data[HD_W-1:0];
  assign j_ip_csum  = s_job_data[HD_W+:16];
  assign j_ip_tot   = s_job_data[HD_W+16+:16];
  assign j_udp_len  = s_job_data[HD_W+32+:16];
  assign j_nb       = s_job_data[HD_W+48+:CNT_W];
  assign j_pb       = s_job_data[HD_W+48+CNT_W+:CNT_W];
  assign j_jc       = s_job_data[HD_W+48+2*CNT_W+:CNT_W];
  assign j_crc_lane = s_job_data[HD_W+48+3*CNT_W+:LOG2K];
  assign j_last_cnt = s_job_data[HD_W+48+3*CNT_W+LOG2K+:LOG2K];
  assign j_cls      = s_job_data[BJ_W-1-:2];
  assign j_th       = j_desc[`OMR_HD_TH+:`OMR_TH_W];
  assign j_dmac     = j_desc[`OMR_HD_DMAC+:48];
  assign j_dip      = j_desc[`OMR_HD_DIP+:32];
  assign j_sport    = j_desc[`OMR_HD_SPORT+:16];
  assign j_tos      = j_desc[`OMR_HD_TOS+:8];
  assign j_vtci     = j_desc[`OMR_HD_VTCI+:16];
  assign j_vlan     = j_desc[`OMR_HD_VLAN];
  assign j_raw      = j_desc[`OMR_HD_RAW];

  // Big-endian fields in a little-endian byte vector: the first byte sent is the low byte.
  function [15:0] be16;
    input [15:0] v;
    begin
      be16 = {v[7:0], v[15:8]};
    end
  endfunction

  function [31:0] be32;
    input [31:0] v;
    begin
      be32 = {v[7:0], v[15:8], v[23:16], v[31:24]};
    end
  endfunction

  function [47:0] be48;
    input [47:0] v;
    begin
      be48 = {v[7:0], v[15:8], v[23:16], v[31:24], v[39:32], v[47:40]};
    end
  endfunction

  // ------------------------------------------------------------------------------------------
  // Header bytes, byte b at [8*b +: 8]: untagged, then with the 802.1Q tag after the MACs.
  // ------------------------------------------------------------------------------------------
  wire [(`OMR_HDRS_LEN*8)-1:0] hdr_plain;
  wire [    (HDR_BYTES*8)-1:0] hdr_tagged;
  wire [    (HDR_BYTES*8)-1:0] hdr_any;

  // The UDP checksum field is left zero here and written as the beat leaves (the frame's sums
  // come after its job).
  assign hdr_plain = {
    j_th,
    16'h0000,
    be16(j_udp_len),
    be16(cfg_udp_port),
    be16(j_sport),
    be32(j_dip),
    be32(cfg_local_ip),
    be16(j_ip_csum),
    `OMR_IPPROTO_UDP,
    cfg_ttl,
    16'h0040,  // flags and fragment offset: DF (bytes 20..21 = 0x40 0x00)
    16'h0000,  // identification
    be16(j_ip_tot),
    j_tos,
    8'h45,  // version 4, IHL 5
    be16(`OMR_ETYPE_IPV4),
    be48(cfg_local_mac),
    be48(j_dmac)
  };
  assign hdr_tagged = {
    hdr_plain[(`OMR_HDRS_LEN*8)-1:96], be16(j_vtci), be16(`OMR_ETYPE_VLAN), hdr_plain[95:0]
  };
  assign hdr_any = j_vlan ? hdr_tagged : {{(`OMR_VLAN_LEN * 8) {1'b0}}, hdr_plain};

  // CRC trailer lane mask, positioned at the trailer's first lane; lanes at KEEP_W and above
  // spill into the following beat. The trailer bytes are placed when the sums are taken.
  wire [ OVL_B-1:0] ovl_mask;
  wire [KEEP_W-1:0] last_keep;

  assign ovl_mask = {{(OVL_B - 4) {1'b0}}, 4'hF} << j_crc_lane;

  // Last beat's byte count; 0 means a full beat.
  assign last_keep = (j_last_cnt == {LOG2K{1'b0}}) ? {KEEP_W{1'b1}} :
      ~({KEEP_W{1'b1}} << j_last_cnt);

  // ------------------------------------------------------------------------------------------
  // Frame registers, loaded at frame start.
  // ------------------------------------------------------------------------------------------
  reg                 active_reg;
  reg                 active_next;
  reg  [   CNT_W-1:0] beat_reg;
  reg  [   CNT_W-1:0] pbc_reg;
  reg                 half_reg;
  reg  [TAIL_B*8-1:0] carry_reg;
  reg  [       511:0] f_hdr_reg;
  reg  [TAIL_B*8-1:0] f_tail_reg;
  reg                 f_raw_reg;
  reg                 f_vlan_reg;
  reg  [   CNT_W-1:0] f_last_beat_reg;
  reg  [   CNT_W-1:0] f_pb_reg;
  reg  [   CNT_W-1:0] f_pb_last_reg;
  reg  [   CNT_W-1:0] f_jc_reg;
  reg  [   CNT_W-1:0] f_jc_next_reg;
  reg  [ OVL_B*8-1:0] f_ovl_data_reg;
  reg  [   OVL_B-1:0] f_ovl_mask_reg;
  reg  [  KEEP_W-1:0] f_last_keep_reg;
  reg  [         1:0] f_cls_reg;
  reg  [   LOG2K-1:0] f_crc_lane_reg;
  reg  [        15:0] f_csum_reg;
  reg  [        15:0] f_raw_ip_reg;
  reg  [         3:0] f_patch_reg;

  wire                load;
  wire                emit;
  wire                is_last;
  wire                hdr_beat;
  wire                need_pay;
  wire                out_valid;
  wire                out_ready;

  assign is_last     = (beat_reg == f_last_beat_reg);
  assign load        = s_job_valid && (!active_reg || (emit && is_last));
  assign s_job_ready = load;

  always @* begin
    active_next = active_reg;
    if (load) begin
      active_next = 1'b1;
    end else if (emit && is_last) begin
      active_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      active_reg <= 1'b0;
    end else begin
      active_reg <= active_next;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      f_hdr_reg       <= hdr_any[511:0];
      f_tail_reg      <= hdr_any[HDR_BYTES*8-1:512];
      f_raw_reg       <= j_raw;
      f_vlan_reg      <= j_vlan;
      f_last_beat_reg <= j_nb - 1'b1;
      f_pb_reg        <= j_pb;
      f_pb_last_reg   <= j_pb - 1'b1;
      f_jc_reg        <= j_jc;
      f_jc_next_reg   <= j_jc + 1'b1;
      f_ovl_mask_reg  <= ovl_mask;
      f_last_keep_reg <= last_keep;
      f_cls_reg       <= j_cls;
      f_crc_lane_reg  <= j_crc_lane;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Frame sums: the class's head at the first beat (used in that beat and registered), the
  // registers for the later beats. The CRC trailer lies past the 64 header bytes of a
  // transport frame, so it is only needed from the registers.
  // ------------------------------------------------------------------------------------------
  wire        sum_valid;
  wire        sum_take;
  wire        first_beat;
  wire [15:0] head_csum;
  wire [31:0] head_crc;
  wire [15:0] head_raw_ip;
  wire [ 3:0] head_patch;
  wire [15:0] cur_csum;
  wire [15:0] cur_raw_ip;
  wire [ 3:0] cur_patch;
  wire [ 2:0] cls_sel;

  assign cls_sel     = (f_cls_reg == 2'd0) ? 3'b001 : (f_cls_reg == 2'd1) ? 3'b010 : 3'b100;
  assign first_beat  = (beat_reg == {CNT_W{1'b0}});
  assign sum_valid   = |(s_sum_valid & cls_sel);
  assign head_csum   = s_sum_csum[f_cls_reg*16+:16];
  assign head_crc    = s_sum_crc[f_cls_reg*32+:32];
  assign head_raw_ip = s_sum_raw_ip[f_cls_reg*16+:16];
  assign head_patch  = s_sum_patch[f_cls_reg*4+:4];
  assign sum_take    = emit && first_beat;
  assign s_sum_ready = {3{sum_take}} & cls_sel;
  assign cur_csum    = first_beat ? head_csum : f_csum_reg;
  assign cur_raw_ip  = first_beat ? head_raw_ip : f_raw_ip_reg;
  assign cur_patch   = first_beat ? head_patch : f_patch_reg;

  always @(posedge clk) begin
    if (sum_take) begin
      f_csum_reg     <= head_csum;
      f_raw_ip_reg   <= head_raw_ip;
      f_patch_reg    <= head_patch;
      f_ovl_data_reg <= {{((OVL_B - 4) * 8) {1'b0}}, head_crc} << {f_crc_lane_reg, 3'b000};
    end
  end

  // Checksum fields over the first 64 bytes, high byte first: a transport frame's UDP checksum
  // at 40 (44 with the tag); a raw frame's, as its patch asks, IPv4 at 24 and L4 at 40 for UDP
  // or 50 for TCP (4 more with the tag).
  wire         pt_tag;
  wire         pt_tcp;
  wire         pt_ip;
  wire         pt_l4;
  wire [  6:0] rp_ip_at;
  wire [  6:0] rp_l4_at;
  reg  [511:0] rp_data;
  reg  [ 63:0] rp_mask;

  assign pt_tag   = f_raw_reg ? cur_patch[3] : f_vlan_reg;
  assign pt_tcp   = f_raw_reg && cur_patch[2];
  assign pt_l4    = !f_raw_reg || cur_patch[1];
  assign pt_ip    = f_raw_reg && cur_patch[0];
  assign rp_ip_at = pt_tag ? 7'd28 : 7'd24;
  assign rp_l4_at = (pt_tag ? 7'd38 : 7'd34) + (pt_tcp ? 7'd16 : 7'd6);

  integer rb;
  always @* begin
    rp_data = 512'd0;
    rp_mask = 64'd0;
    for (rb = 0; rb < 64; rb = rb + 1) begin
      if (pt_ip && (rb[6:0] == rp_ip_at)) begin
        rp_data[8*rb+:8] = cur_raw_ip[15:8];
        rp_mask[rb]      = 1'b1;
      end
      if (pt_ip && (rb[6:0] == rp_ip_at + 7'd1)) begin
        rp_data[8*rb+:8] = cur_raw_ip[7:0];
        rp_mask[rb]      = 1'b1;
      end
      if (pt_l4 && (rb[6:0] == rp_l4_at)) begin
        rp_data[8*rb+:8] = cur_csum[15:8];
        rp_mask[rb]      = 1'b1;
      end
      if (pt_l4 && (rb[6:0] == rp_l4_at + 7'd1)) begin
        rp_data[8*rb+:8] = cur_csum[7:0];
        rp_mask[rb]      = 1'b1;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Beat assembly.
  // ------------------------------------------------------------------------------------------
  wire [  DATA_W-1:0] hdr_data;
  wire [  DATA_W-1:0] pay;
  wire [TAIL_B*8-1:0] carry_in;
  wire [  DATA_W-1:0] merged_plain;
  wire [  DATA_W-1:0] merged_vlan;
  reg  [  DATA_W-1:0] body;
  wire [  DATA_W-1:0] with_crc;
  wire [  KEEP_W-1:0] keep;
  wire [  DATA_W-1:0] keep_bits;
  wire [  DATA_W-1:0] beat_data;

  generate
    if (HB == 1) begin : g_hdr_one
      assign hdr_data = f_hdr_reg;
      assign hdr_beat = !f_raw_reg && (beat_reg == {CNT_W{1'b0}});
    end else begin : g_hdr_many
      assign hdr_data = f_hdr_reg[beat_reg[HBW-1:0]*DATA_W+:DATA_W];
      assign hdr_beat = !f_raw_reg && (beat_reg < HB[CNT_W-1:0]);
    end
  endgenerate

  assign need_pay = !hdr_beat && (pbc_reg != f_pb_reg);
  assign pay          = !need_pay ? {DATA_W{1'b0}} :
      half_reg ? s_row_data[2*DATA_W-1:DATA_W] : s_row_data[DATA_W-1:0];
  // The header tail starts the first payload beat; later beats start with the top bytes of
  // the payload beat before them.
  assign carry_in = (beat_reg == HB[CNT_W-1:0]) ? f_tail_reg : carry_reg;
  assign merged_plain = {pay[DATA_W-S_PLAIN*8-1:0], carry_in[S_PLAIN*8-1:0]};
  assign merged_vlan = {pay[DATA_W-S_VLAN*8-1:0], carry_in[S_VLAN*8-1:0]};

  always @* begin
    if (f_raw_reg) begin
      body = pay;
    end else if (hdr_beat) begin
      body = hdr_data;
    end else if (f_vlan_reg) begin
      body = merged_vlan;
    end else begin
      body = merged_plain;
    end
  end

  // CRC trailer overlay: in beat jc from its first lane, spilling into beat jc + 1.
  wire at_jc;
  wire at_jc_next;

  assign at_jc      = !f_raw_reg && (beat_reg == f_jc_reg);
  assign at_jc_next = !f_raw_reg && (beat_reg == f_jc_next_reg);

  // The checksum fields of this beat (beats 0 to HB - 1 hold the first 64 bytes).
  wire [DATA_W-1:0] rp_beat_data;
  wire [KEEP_W-1:0] rp_beat_mask;

  generate
    if (HB == 1) begin : g_rp_one
      assign rp_beat_data = rp_data;
      assign rp_beat_mask = (beat_reg == {CNT_W{1'b0}}) ? rp_mask : {KEEP_W{1'b0}};
    end else begin : g_rp_many
      assign rp_beat_data = rp_data[beat_reg[HBW-1:0]*DATA_W+:DATA_W];
      assign rp_beat_mask = (beat_reg < HB[CNT_W-1:0]) ?
          rp_mask[beat_reg[HBW-1:0]*KEEP_W+:KEEP_W] : {KEEP_W{1'b0}};
    end
  endgenerate

  genvar lane;
  generate
    for (lane = 0; lane < KEEP_W; lane = lane + 1) begin : g_crc_lane
      wire in_first;
      assign in_first = at_jc && f_ovl_mask_reg[lane];
      if (lane < 3) begin : g_spill
        wire in_spill;
        assign in_spill = at_jc_next && f_ovl_mask_reg[KEEP_W+lane];
        assign with_crc[8*lane+:8] = in_first ? f_ovl_data_reg[8*lane+:8] :
            in_spill ? f_ovl_data_reg[8*(KEEP_W+lane)+:8] :
            rp_beat_mask[lane] ? rp_beat_data[8*lane+:8] : body[8*lane+:8];
      end else begin : g_no_spill
        assign with_crc[8*lane+:8] = in_first ? f_ovl_data_reg[8*lane+:8] :
            rp_beat_mask[lane] ? rp_beat_data[8*lane+:8] : body[8*lane+:8];
      end
    end
  endgenerate

  assign keep = is_last ? f_last_keep_reg : {KEEP_W{1'b1}};
  generate
    for (lane = 0; lane < KEEP_W; lane = lane + 1) begin : g_keep_bits
      assign keep_bits[8*lane+:8] = {8{keep[lane]}};
    end
  endgenerate
  assign beat_data = with_crc & keep_bits;

  // A frame with payload starts only once its first row is at hand: from then on the rows
  // (read one per cycle, used one per two beats) are ahead of the beats, so the frame's beats
  // leave on consecutive cycles while the output is ready (the cut-through TX FIFO relies on
  // it).
  // The first beat also waits for the frame's sums.
  wire first_wait;
  assign first_wait = first_beat && (f_pb_reg != {CNT_W{1'b0}});
  assign out_valid   = active_reg && (!(need_pay || first_wait) || s_row_valid) &&
      (!first_beat || sum_valid);
  assign emit = out_valid && out_ready;
  // A row is used up after its high beat, or after the frame's last payload beat.
  assign s_row_ready = emit && need_pay && (half_reg || (pbc_reg == f_pb_last_reg));

  always @(posedge clk) begin
    if (load) begin
      beat_reg <= {CNT_W{1'b0}};
      pbc_reg  <= {CNT_W{1'b0}};
      half_reg <= 1'b0;
    end else if (emit) begin
      beat_reg <= beat_reg + 1'b1;
      if (need_pay) begin
        pbc_reg  <= pbc_reg + 1'b1;
        half_reg <= !half_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (emit && need_pay) begin
      if (f_vlan_reg) begin
        carry_reg <= pay[DATA_W-1-:S_VLAN*8];
      end else begin
        carry_reg <= {{((S_VLAN - S_PLAIN) * 8) {1'b0}}, pay[DATA_W-1-:S_PLAIN*8]};
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Output skid buffer.
  // ------------------------------------------------------------------------------------------
  wire [OUT_W-1:0] out_data;

  omr_skid_buf #(
      .WIDTH(OUT_W)
  ) u_out (
      .clk    (clk),
      .rst    (rst),
      .s_valid(out_valid),
      .s_ready(out_ready),
      .s_data ({is_last, keep, beat_data}),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (out_data)
  );

  assign m_data   = out_data[DATA_W-1:0];
  assign m_keep   = out_data[DATA_W+:KEEP_W];
  assign m_last   = out_data[OUT_W-1];

  // ------------------------------------------------------------------------------------------
  // Events.
  // ------------------------------------------------------------------------------------------
  assign ev_beat  = {3{emit}} & cls_sel;
  assign ev_frame = {3{emit && is_last}} & cls_sel;
  assign ev_idle  = (active_reg || s_job_valid) && out_ready && !emit;
  assign ev_stall = out_valid && !out_ready;

endmodule
