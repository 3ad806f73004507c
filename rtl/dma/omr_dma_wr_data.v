// omr_dma_wr_data: write data engine: realignment to the destination address, strobes, W.
// Function: takes write requests in AW order from the request queue and, for each, the source
//   beats of its client: context or completion write data (packed from lane 0) or scatter
//   payload beats (the request's first byte at its source lane). Each source beat is one slot:
//   its bytes are rotated to the destination lanes (omr_dma_rot) and merged (omr_dma_merge)
//   into W beats whose strobes cover exactly the destination bytes. A source beat whose bytes
//   spill past a full W beat leaves the spill in the accumulator; the request's last source
//   beat may need one flush slot for it. wlast comes from the burst queue, filled by
//   omr_dma_wr_ctl when it presents each AW, so a burst's W beats never precede its AW. Its
//   entries are reserved earlier, when a burst enters the AW output buffer (bb_rsv, credits).
// Latency: source beat to W valid four cycles, and a burst's first W valid one cycle after
//   its AW valid at the earliest; one source beat per cycle (a flush slot costs one cycle at
//   the end of a request whose last source beat overflows).
// Handshakes: source channels and W valid/ready (source ready does not depend on its valid);
//   the request queue's registered s_ready and the burst queue's credits are checked by
//   omr_dma_wr_ctl before it pushes.
`include "omr_defs.vh"

module omr_dma_wr_data #(
    parameter DATA_W = 512
) (
    input  wire                         clk,              // clock
    input  wire                         rst,              // synchronous reset
    // request queue, from omr_dma_wr_ctl in AW order
    input  wire                         wq_valid,         // request pushed
    output wire                         wq_ready,         // space (registered)
    input  wire [                  1:0] wq_src,           // 0 context, 1 completion, 2 scatter
    input  wire [ $clog2(DATA_W/8)-1:0] wq_slane,         // source lane of the first byte
    input  wire [ $clog2(DATA_W/8)-1:0] wq_dlane,         // destination lane of the first byte
    input  wire [                 12:0] wq_len,           // length, 1 to 4096
    // burst queue, one entry per AW presented
    input  wire                         bb_rsv,           // entry reserved
    output wire                         bb_ready,         // an entry free to reserve (reg.)
    input  wire                         bb_valid,         // burst pushed, its AW presented
    input  wire [$clog2(8192/DATA_W):0] bb_beats,         // beats of the burst
    // context write-back data
    input  wire                         s_ctx_wrd_valid,  // beat valid
    output wire                         s_ctx_wrd_ready,  // beat taken
    input  wire [           DATA_W-1:0] s_ctx_wrd_data,   // data packed from lane 0
    input  wire                         s_ctx_wrd_last,   // last beat of the request
    // completion write data
    input  wire                         s_cpl_wrd_valid,  // beat valid
    output wire                         s_cpl_wrd_ready,  // beat taken
    input  wire [           DATA_W-1:0] s_cpl_wrd_data,   // data packed from lane 0
    input  wire                         s_cpl_wrd_last,   // last beat of the request
    // scatter payload from omr_dma_scat
    input  wire                         s_sdat_valid,     // beat valid
    output wire                         s_sdat_ready,     // beat taken
    input  wire [           DATA_W-1:0] s_sdat_data,      // RX buffer beat
    // AXI write data channel
    output wire                         m_axi_wvalid,     // beat valid
    input  wire                         m_axi_wready,     // beat taken
    output wire [           DATA_W-1:0] m_axi_wdata,      // data at its address lanes
    output wire [         DATA_W/8-1:0] m_axi_wstrb,      // byte strobes
    output wire                         m_axi_wlast       // last beat of the burst
);

  // Queues and FIFOs above 512 bits sit in register-file macros (Architecture, Timing, Area).
  localparam FIFO_FLOP_MAX = 512;
  localparam KEEP_W = DATA_W / 8;
  localparam LANE_W = $clog2(KEEP_W);
  localparam MAX_BEATS = `OMR_AXI_MAX_BURST_BYTES / KEEP_W;
  localparam BEATS_W = $clog2(MAX_BEATS) + 1;
  localparam WQ_W = 2 + 2 * LANE_W + 13;
  localparam WF_D = 8;
  localparam BQ_D = 8;
  localparam BQC_W = $clog2(BQ_D + 1);
  localparam WC_W = $clog2(WF_D + 1);
  localparam SRC_CTX = 2'd0;
  localparam SRC_CPL = 2'd1;
  localparam SIDE_W = 3 * LANE_W + 3;

  // ------------------------------------------------------------------------------------------
  // Queues
  // ------------------------------------------------------------------------------------------
  wire               h_valid;
  wire [   WQ_W-1:0] h_data;
  wire               h_pop;
  wire [        1:0] h_src;
  wire [ LANE_W-1:0] h_slane;
  wire [ LANE_W-1:0] h_dlane;
  wire [       12:0] h_len;
  wire [        2:0] wq_count;
  wire               bq_valid;
  wire [BEATS_W-1:0] bq_beats;
  wire               bq_pop;
  wire               bq_space;
  wire [  BQC_W-1:0] bq_count;
  wire [  BQC_W-1:0] bq_cred;

  omr_sync_fifo #(
      .WIDTH(WQ_W),
      .DEPTH(4)
  ) u_wq (
      .clk    (clk),
      .rst    (rst),
      .s_valid(wq_valid),
      .s_ready(wq_ready),
      .s_data ({wq_src, wq_slane, wq_dlane, wq_len}),
      .m_valid(h_valid),
      .m_ready(h_pop),
      .m_data (h_data),
      .count  (wq_count)
  );

  // Burst queue credits: an entry is reserved at bb_rsv and returned when its burst's last W
  // beat leaves. Entries held plus reservations not yet pushed never exceed BQ_D, so the push
  // of a reserved burst (when its AW is presented) always finds space.
  omr_credit_cnt #(
      .WIDTH(BQC_W),
      .INIT (BQ_D)
  ) u_bq_cred (
      .clk     (clk),
      .rst     (rst),
      .take    (bb_rsv),
      .take_amt({{(BQC_W - 1) {1'b0}}, 1'b1}),
      .give    (bq_pop),
      .give_amt({{(BQC_W - 1) {1'b0}}, 1'b1}),
      .avail   (bq_cred)
  );

  assign bb_ready = (bq_cred != {BQC_W{1'b0}});

  omr_sync_fifo #(
      .WIDTH(BEATS_W),
      .DEPTH(BQ_D)
  ) u_bq (
      .clk    (clk),
      .rst    (rst),
      .s_valid(bb_valid),
      .s_ready(bq_space),
      .s_data (bb_beats),
      .m_valid(bq_valid),
      .m_ready(bq_pop),
      .m_data (bq_beats),
      .count  (bq_count)
  );

  assign {h_src, h_slane, h_dlane, h_len} = h_data;

  // ------------------------------------------------------------------------------------------
  // Slot engine: byte accounting of the head request
  // ------------------------------------------------------------------------------------------
  reg               started_reg;
  reg  [      12:0] rem_reg;
  reg  [LANE_W-1:0] fill_reg;
  reg               ofirst_reg;
  reg               fpend_reg;
  reg  [LANE_W-1:0] fhi_reg;

  wire              first;
  wire [LANE_W-1:0] lane0;
  wire [      12:0] rem;
  wire [LANE_W-1:0] fill;
  wire              ofirst;
  wire [  LANE_W:0] room;
  wire              rend;
  wire [  LANE_W:0] c;
  wire [  LANE_W:0] t;
  wire              full;
  wire              emit;
  wire              flush;
  wire [  WC_W-1:0] cred;
  wire              cred_nz;
  wire              src_valid;
  wire [DATA_W-1:0] src_data;
  wire              slot_ok;
  wire              go_data;
  wire              go_flush;

  assign first = !started_reg;
  assign lane0 = first ? h_slane : {LANE_W{1'b0}};
  assign rem = first ? h_len : rem_reg;
  assign fill = first ? h_dlane : fill_reg;
  assign ofirst = first || ofirst_reg;
  assign room = KEEP_W[LANE_W:0] - {1'b0, lane0};
  assign rend = (rem <= {{(12 - LANE_W) {1'b0}}, room});
  assign c = rend ? rem[LANE_W:0] : room;
  assign t = {1'b0, fill} + c;
  assign full = t[LANE_W];
  assign emit = full || rend;
  assign flush = rend && full && (t[LANE_W-1:0] != {LANE_W{1'b0}});
  assign cred_nz = (cred != {WC_W{1'b0}});

  assign src_valid = (h_src == SRC_CTX) ? s_ctx_wrd_valid :
      (h_src == SRC_CPL) ? s_cpl_wrd_valid : s_sdat_valid;
  assign src_data = (h_src == SRC_CTX) ? s_ctx_wrd_data :
      (h_src == SRC_CPL) ? s_cpl_wrd_data : s_sdat_data;

  // A source beat is taken when its request is at the head, no flush is pending and, if the
  // slot emits a W beat, the W FIFO has a reserved entry for it.
  assign slot_ok = !fpend_reg && h_valid && (!emit || cred_nz);
  assign go_data = slot_ok && src_valid;
  assign go_flush = fpend_reg && cred_nz;
  assign h_pop = go_data && rend;

  assign s_ctx_wrd_ready = slot_ok && (h_src == SRC_CTX);
  assign s_cpl_wrd_ready = slot_ok && (h_src == SRC_CPL);
  assign s_sdat_ready = slot_ok && (h_src != SRC_CTX) && (h_src != SRC_CPL);

  always @(posedge clk) begin
    if (rst) begin
      started_reg <= 1'b0;
      fpend_reg   <= 1'b0;
    end else if (go_flush) begin
      fpend_reg <= 1'b0;
    end else if (go_data) begin
      started_reg <= !rend;
      fpend_reg   <= flush;
    end
  end

  always @(posedge clk) begin
    if (go_data) begin
      rem_reg    <= rem - {{(12 - LANE_W) {1'b0}}, c};
      fill_reg   <= t[LANE_W-1:0];
      ofirst_reg <= ofirst && !emit;
      fhi_reg    <= t[LANE_W-1:0];
    end
  end

  // P1: the slot and its source beat, into the rotator.
  reg              p1_valid_reg;
  reg [DATA_W-1:0] p1_data_reg;
  reg [LANE_W-1:0] p1_rot_reg;
  reg [SIDE_W-1:0] p1_side_reg;

  always @(posedge clk) begin
    if (rst) begin
      p1_valid_reg <= 1'b0;
    end else begin
      p1_valid_reg <= go_data || go_flush;
    end
  end

  // Side: fill, lo, hi, emit, flush. The flush beat is never a request's first W beat.
  always @(posedge clk) begin
    if (go_flush) begin
      p1_side_reg <= {{LANE_W{1'b0}}, {LANE_W{1'b0}}, {1'b0, fhi_reg}, 1'b1, 1'b1};
    end else if (go_data) begin
      p1_data_reg <= src_data;
      p1_rot_reg <= lane0 - fill;
      p1_side_reg <= {
        fill, ofirst ? h_dlane : {LANE_W{1'b0}}, full ? KEEP_W[LANE_W:0] : t, emit, 1'b0
      };
    end
  end

  // ------------------------------------------------------------------------------------------
  // Rotate, merge, W FIFO
  // ------------------------------------------------------------------------------------------
  wire                     r_valid;
  wire [       DATA_W-1:0] r_data;
  wire [       SIDE_W-1:0] r_side;
  wire                     mg_valid;
  wire [       DATA_W-1:0] mg_data;
  wire [       KEEP_W-1:0] mg_keep;
  wire                     mg_stream;
  wire                     wf_ready;
  wire                     wf_valid;
  wire [DATA_W+KEEP_W-1:0] wf_out;
  wire [         WC_W-1:0] wf_count;
  wire                     w_hs;
  reg  [      BEATS_W-1:0] wcnt_reg;
  wire                     wlast;

  omr_dma_rot #(
      .DATA_W(DATA_W),
      .SIDE_W(SIDE_W)
  ) u_rot (
      .clk    (clk),
      .rst    (rst),
      .s_valid(p1_valid_reg),
      .s_data (p1_data_reg),
      .s_rot  (p1_rot_reg),
      .s_side (p1_side_reg),
      .m_valid(r_valid),
      .m_data (r_data),
      .m_side (r_side)
  );

  omr_dma_merge #(
      .DATA_W(DATA_W),
      .NS    (1)
  ) u_merge (
      .clk     (clk),
      .s_valid (r_valid),
      .s_stream(1'b0),
      .s_data  (r_data),
      .s_zero  (1'b0),
      .s_fill  (r_side[SIDE_W-1-:LANE_W]),
      .s_lo    (r_side[SIDE_W-LANE_W-1-:LANE_W]),
      .s_hi    (r_side[LANE_W+2:2]),
      .s_emit  (r_side[1]),
      .s_flush (r_side[0]),
      .m_valid (mg_valid),
      .m_stream(mg_stream),
      .m_data  (mg_data),
      .m_keep  (mg_keep)
  );

  omr_ram_fifo #(
      .WIDTH        (DATA_W + KEEP_W),
      .DEPTH        (WF_D),
      .RAM_HOLD     (0),
      .SYNC_TIMING  (1),
      .FLOP_MAX_BITS(FIFO_FLOP_MAX)
  ) u_wf (
      .clk    (clk),
      .rst    (rst),
      .s_valid(mg_valid),
      .s_ready(wf_ready),
      .s_data ({mg_data, mg_keep}),
      .m_valid(wf_valid),
      .m_ready(w_hs),
      .m_data (wf_out),
      .count  (wf_count)
  );

  omr_credit_cnt #(
      .WIDTH(WC_W),
      .INIT (WF_D)
  ) u_cred (
      .clk     (clk),
      .rst     (rst),
      .take    ((go_data && emit) || go_flush),
      .take_amt({{(WC_W - 1) {1'b0}}, 1'b1}),
      .give    (w_hs),
      .give_amt({{(WC_W - 1) {1'b0}}, 1'b1}),
      .avail   (cred)
  );

  // A W beat leaves only while its burst's AW has been presented (burst queue not empty).
  assign m_axi_wvalid = wf_valid && bq_valid;
  assign w_hs         = m_axi_wvalid && m_axi_wready;
  assign wlast        = (wcnt_reg == bq_beats - 1'b1);
  assign bq_pop       = w_hs && wlast;

  always @(posedge clk) begin
    if (rst) begin
      wcnt_reg <= {BEATS_W{1'b0}};
    end else if (w_hs) begin
      wcnt_reg <= wlast ? {BEATS_W{1'b0}} : wcnt_reg + 1'b1;
    end
  end

  assign m_axi_wdata = wf_out[DATA_W+KEEP_W-1:KEEP_W];
  assign m_axi_wstrb = wf_out[KEEP_W-1:0];
  assign m_axi_wlast = wlast;

  // The byte counts of the requests decide where each ends, so the clients' last flags are
  // only compared with them by the bound checker; FIFO space follows from the credits.
  // verilator lint_off UNUSEDSIGNAL
  wire unused_wd = s_ctx_wrd_last | s_cpl_wrd_last | mg_stream | wf_ready | (|wf_count) |
      (|wq_count) | (|bq_count) | bq_space;
  // verilator lint_on UNUSEDSIGNAL

endmodule
