// omr_dma_rd_drain: per-stream in-order drain of the read ROB and byte accounting.
// Function: each read stream has a queue of burst records in request order. Every cycle one
//   stream (round-robin over the ready ones) gets a slot: the next beat of its head burst
//   whose data is in the ROB and, if the slot produces an output beat, an output FIFO credit.
//   The byte accounting of the slot (input bytes c, fill level, output beat emitted or not,
//   keep range, rotate amount, flush of an overflow beat) is computed here and travels with
//   the beat to the rotator and the merge stage. Descriptor, context and key streams read a
//   burst only once all of it is in the ROB, so that its error flag is known on its first
//   beat; gather streams read beat by beat and report the error on the packet's last beat.
// Latency: slot to ROB read one cycle (S1), RAM data in the next (S2 side registers).
// Handshakes: queue push without ready (slots reserved by omr_dma_rd_issue); rd_valid/rd_go
//   to the ROB (S1 holds while rd_go is low); q_pop, ch_free, out_pop and p_valid are strobes.
// Ordering: a chunk is released in the cycle its last beat of this burst is read, never
//   earlier, so its reallocation cannot overwrite unread data.
`include "omr_defs.vh"

module omr_dma_rd_drain #(
    parameter DATA_W     = 512,
    parameter AXI_RD_OUT = 64,
    parameter ROB_BYTES  = 16384
) (
    input  wire                                    clk,             // clock
    input  wire                                    rst,             // synchronous reset
    // burst records from omr_dma_rd_issue
    input  wire                                    q_push_valid,    // record pushed
    input  wire [                             2:0] q_push_stream,   // stream of the record
    input  wire [     4*$clog2(ROB_BYTES/256)-1:0] q_push_chunks,   // ROB chunks of the burst
    input  wire [            $clog2(DATA_W/8)-1:0] q_push_lane0,    // lane of the first byte
    input  wire [                            10:0] q_push_bytes,    // bytes of the burst
    input  wire [         $clog2(8192/DATA_W)-1:0] q_push_lastj,    // index of the last beat
    input  wire                                    q_push_pfirst,   // first burst of a packet
    input  wire                                    q_push_plast,    // last burst of a packet
    input  wire                                    q_push_zero,     // zero burst, no ROB data
    input  wire [                             7:0] q_push_tag,      // client tag
    output wire [                             4:0] q_pop,           // a record left a queue
    // ROB beat state and read port
    input  wire [        ROB_BYTES/(DATA_W/8)-1:0] vbits,           // beat written, not read
    input  wire [        ROB_BYTES/(DATA_W/8)-1:0] ebits,           // burst error to the beat
    output wire                                    rd_valid,        // ROB read request
    output wire [$clog2(ROB_BYTES/(DATA_W/8))-1:0] rd_idx,          // ROB beat index
    input  wire                                    rd_go,           // the read is done now
    // chunk release to omr_dma_rd_issue
    output wire                                    ch_free_valid,   // chunk released
    output wire [       $clog2(ROB_BYTES/256)-1:0] ch_free_idx,     // released chunk
    output wire [                             2:0] ch_free_stream,  // stream that held it
    // output FIFO credit returns
    input  wire [                             4:0] out_pop,         // an output beat left
    // slot to the rotator, aligned with the ROB data of the cycle after rd_go
    output wire                                    p_valid,         // slot present
    output wire [            $clog2(DATA_W/8)-1:0] p_rot,           // rotate amount
    output wire [                             2:0] p_stream,        // stream
    output wire                                    p_zero,          // zero data
    output wire                                    p_flush,         // output the accumulator
    output wire                                    p_emit,          // output a beat
    output wire [            $clog2(DATA_W/8)-1:0] p_fill,          // merge boundary
    output wire [              $clog2(DATA_W/8):0] p_hi,            // keep lanes below
    output wire                                    p_last,          // last beat of request
    output wire                                    p_err,           // error flag of the beat
    output wire [                             7:0] p_tag            // client tag
);

  // Queues and FIFOs above 512 bits sit in register-file macros (Architecture, Timing, Area).
  localparam FIFO_FLOP_MAX = 512;
  localparam NS = 5;
  localparam S_GREQ = 3;
  localparam S_GRSP = 4;
  localparam KEEP_W = DATA_W / 8;
  localparam LANE_W = $clog2(KEEP_W);
  localparam CHUNK_BYTES = 256;
  localparam CB = CHUNK_BYTES / KEEP_W;
  localparam CBW = $clog2(CB);
  localparam ROB_CHUNKS = ROB_BYTES / CHUNK_BYTES;
  localparam CH_W = $clog2(ROB_CHUNKS);
  localparam CPB = `OMR_AXI_MAX_BURST_BYTES / CHUNK_BYTES;
  localparam MAX_BEATS = `OMR_AXI_MAX_BURST_BYTES / KEEP_W;
  localparam JB = $clog2(MAX_BEATS);
  localparam ROB_BEATS = ROB_BYTES / KEEP_W;
  localparam RB_W = $clog2(ROB_BEATS);
  localparam QD_SMALL = 16;
  localparam QD_GATHER = (AXI_RD_OUT > 16) ? AXI_RD_OUT : 16;
  localparam QE_W = CPB * CH_W + LANE_W + 11 + JB + 3 + 8;
  localparam OD_SMALL = 4;
  localparam OD_GATHER = 8;
  localparam OC_W = 4;

  generate
    if (CB < 2 || ROB_CHUNKS < 2 * CPB) begin : g_bad_sizes
      $error("omr_dma_rd_drain: need DATA_W <= 1024 and ROB_BYTES >= 2048");
    end
  endgenerate

  wire [QE_W-1:0] q_in;
  wire [  NS-1:0] cand;
  wire [  NS-1:0] grant;
  wire [     2:0] grant_idx;
  wire            s1_free;

  assign q_in = {
    q_push_chunks,
    q_push_lane0,
    q_push_bytes,
    q_push_lastj,
    q_push_pfirst,
    q_push_plast,
    q_push_zero,
    q_push_tag
  };

  // Slot fields of each stream, selected by the grant.
  wire [    NS-1:0] c_ramrd;
  wire [    NS-1:0] c_zero;
  wire [    NS-1:0] c_flush;
  wire [    NS-1:0] c_emit;
  wire [    NS-1:0] c_last;
  wire [    NS-1:0] c_err;
  wire [    NS-1:0] c_chfree;
  wire [  RB_W-1:0] c_ridx   [0:NS-1];
  wire [LANE_W-1:0] c_rot    [0:NS-1];
  wire [LANE_W-1:0] c_fill   [0:NS-1];
  wire [  LANE_W:0] c_hi     [0:NS-1];
  wire [       7:0] c_tag    [0:NS-1];
  wire [  CH_W-1:0] c_chidx  [0:NS-1];

  genvar s;
  generate
    for (s = 0; s < NS; s = s + 1) begin : g_stream
      localparam GATHER = (s == S_GREQ || s == S_GRSP) ? 1 : 0;
      localparam QD = (GATHER != 0) ? QD_GATHER : QD_SMALL;
      localparam OD = (GATHER != 0) ? OD_GATHER : OD_SMALL;
      localparam [2:0] SIDX = s;

      wire                    h_valid;
      wire [        QE_W-1:0] h_data;
      wire                    q_ready;
      wire [$clog2(QD+1)-1:0] q_count;
      wire [    CPB*CH_W-1:0] h_chunks;
      wire [      LANE_W-1:0] h_lane0;
      wire [            10:0] h_bytes;
      wire [          JB-1:0] h_lastj;
      wire                    h_pfirst;
      wire                    h_plast;
      wire                    h_zero;
      wire [             7:0] h_tag;
      wire [        OC_W-1:0] cred;

      reg  [          JB-1:0] j_reg;
      reg  [            10:0] rem_reg;
      reg  [      LANE_W-1:0] fill_reg;
      reg                     fpend_reg;
      reg  [      LANE_W-1:0] fhi_reg;
      reg                     sticky_reg;
      reg  [             7:0] ftag_reg;

      wire                    j0;
      wire [      LANE_W-1:0] lane0;
      wire [            10:0] rem;
      wire [        LANE_W:0] room;
      wire                    bend;
      wire [        LANE_W:0] c;
      wire [        LANE_W:0] t;
      wire                    full;
      wire                    pend;
      wire                    emit;
      wire                    flush;
      wire [        CH_W-1:0] chunk_j;
      wire [        RB_W-1:0] ridx;
      wire [        RB_W-1:0] lidx;
      wire                    avail;
      wire                    err_b;
      wire                    sticky_new;
      wire                    last_out;
      wire                    cred_nz;
      wire                    take;

      omr_ram_fifo #(
          .WIDTH        (QE_W),
          .DEPTH        (QD),
          .RAM_HOLD     (0),
          .FLOP_MAX_BITS(FIFO_FLOP_MAX)
      ) u_q (
          .clk    (clk),
          .rst    (rst),
          .s_valid(q_push_valid && (q_push_stream == SIDX)),
          .s_ready(q_ready),
          .s_data (q_in),
          .m_valid(h_valid),
          .m_ready(q_pop[s]),
          .m_data (h_data),
          .count  (q_count)
      );

      // Queue slots are reserved at grant; the checker asserts q_ready on every push.
      // verilator lint_off UNUSEDSIGNAL
      wire unused_q = q_ready | (|q_count);
      // verilator lint_on UNUSEDSIGNAL

      assign {h_chunks, h_lane0, h_bytes, h_lastj, h_pfirst, h_plast, h_zero, h_tag} = h_data;

      // Byte accounting of the head beat. The first beat of a burst starts at its lane0, the
      // others at lane 0; c bytes of it are payload; t is the fill after merging them.
      assign j0 = (j_reg == {JB{1'b0}});
      assign lane0 = j0 ? h_lane0 : {LANE_W{1'b0}};
      assign rem = j0 ? h_bytes : rem_reg;
      assign room = KEEP_W[LANE_W:0] - {1'b0, lane0};
      assign bend = (rem <= {{(10 - LANE_W) {1'b0}}, room});
      assign c = bend ? rem[LANE_W:0] : room;
      assign t = {1'b0, fill_reg} + c;
      assign full = t[LANE_W];
      assign pend = bend && h_plast;
      assign emit = full || pend;
      assign flush = pend && full && (t[LANE_W-1:0] != {LANE_W{1'b0}});
      assign last_out = pend && !flush;

      assign chunk_j = h_chunks[CH_W*j_reg[JB-1:CBW]+:CH_W];
      assign ridx = {chunk_j, j_reg[CBW-1:0]};
      assign lidx = {h_chunks[CH_W*h_lastj[JB-1:CBW]+:CH_W], h_lastj[CBW-1:0]};

      if (GATHER != 0) begin : g_cut
        assign avail = h_zero || vbits[ridx];
        assign err_b = h_zero || ebits[ridx];
        // lidx is used only by the store-and-forward streams.
        // verilator lint_off UNUSEDSIGNAL
        wire unused_lidx = |lidx;
        // verilator lint_on UNUSEDSIGNAL
      end else begin : g_saf
        assign avail = h_zero || (vbits[ridx] && vbits[lidx]);
        assign err_b = h_zero || ebits[lidx];
      end

      assign sticky_new = (j0 && h_pfirst) ? err_b : (sticky_reg || err_b);
      assign cred_nz    = (cred != {OC_W{1'b0}});
      assign cand[s]    = fpend_reg ? cred_nz : (h_valid && avail && (!emit || cred_nz));
      assign take       = grant[s] && (fpend_reg || emit);
      assign q_pop[s]   = grant[s] && !fpend_reg && bend;

      assign c_ramrd[s] = !fpend_reg && !h_zero;
      assign c_zero[s]  = fpend_reg || h_zero;
      assign c_flush[s] = fpend_reg;
      assign c_emit[s]  = fpend_reg || emit;
      assign c_last[s]  = fpend_reg || last_out;
      if (GATHER != 0) begin : g_err_last
        assign c_err[s] = fpend_reg ? sticky_reg : (last_out && sticky_new);
      end else begin : g_err_all
        assign c_err[s] = fpend_reg ? sticky_reg : sticky_new;
      end
      assign c_chfree[s] = !fpend_reg && !h_zero && ((j_reg[CBW-1:0] == {CBW{1'b1}}) || bend);
      assign c_ridx[s]   = ridx;
      assign c_rot[s]    = lane0 - fill_reg;
      assign c_fill[s]   = fpend_reg ? {LANE_W{1'b0}} : fill_reg;
      assign c_hi[s]     = fpend_reg ? {1'b0, fhi_reg} : (full ? KEEP_W[LANE_W:0] : t);
      assign c_tag[s]    = fpend_reg ? ftag_reg : h_tag;
      assign c_chidx[s]  = chunk_j;

      // Output FIFO space of this stream: taken by a slot that emits, returned on a pop.
      omr_credit_cnt #(
          .WIDTH(OC_W),
          .INIT (OD)
      ) u_cred (
          .clk     (clk),
          .rst     (rst),
          .take    (take),
          .take_amt({{(OC_W - 1) {1'b0}}, 1'b1}),
          .give    (out_pop[s]),
          .give_amt({{(OC_W - 1) {1'b0}}, 1'b1}),
          .avail   (cred)
      );

      always @(posedge clk) begin
        if (rst) begin
          j_reg     <= {JB{1'b0}};
          fill_reg  <= {LANE_W{1'b0}};
          fpend_reg <= 1'b0;
        end else if (grant[s]) begin
          if (fpend_reg) begin
            fpend_reg <= 1'b0;
          end else begin
            j_reg     <= bend ? {JB{1'b0}} : j_reg + 1'b1;
            fill_reg  <= pend ? {LANE_W{1'b0}} : t[LANE_W-1:0];
            fpend_reg <= flush;
          end
        end
      end

      always @(posedge clk) begin
        if (grant[s] && !fpend_reg) begin
          rem_reg    <= rem - {{(10 - LANE_W) {1'b0}}, c};
          fhi_reg    <= t[LANE_W-1:0];
          sticky_reg <= sticky_new;
          ftag_reg   <= h_tag;
        end
      end
    end
  endgenerate

  // ------------------------------------------------------------------------------------------
  // Slot selection and S1 (ROB read) / S2 (ROB data) registers
  // ------------------------------------------------------------------------------------------
  reg               s1_valid_reg;
  reg  [       2:0] s1_stream_reg;
  reg               s1_ramrd_reg;
  reg  [  RB_W-1:0] s1_ridx_reg;
  reg               s1_zero_reg;
  reg               s1_flush_reg;
  reg               s1_emit_reg;
  reg               s1_last_reg;
  reg               s1_err_reg;
  reg               s1_chfree_reg;
  reg  [LANE_W-1:0] s1_rot_reg;
  reg  [LANE_W-1:0] s1_fill_reg;
  reg  [  LANE_W:0] s1_hi_reg;
  reg  [       7:0] s1_tag_reg;
  reg  [  CH_W-1:0] s1_chidx_reg;
  wire              s1_adv;
  wire              any_grant;

  assign s1_adv    = s1_valid_reg && (!s1_ramrd_reg || rd_go);
  assign s1_free   = !s1_valid_reg || s1_adv;
  assign any_grant = |grant;

  omr_rr_arb #(
      .N(NS)
  ) u_arb (
      .clk      (clk),
      .rst      (rst),
      .req      (cand & {NS{s1_free}}),
      .grant    (grant),
      .grant_idx(grant_idx),
      .accept   (any_grant)
  );

  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
    end else if (s1_free) begin
      s1_valid_reg <= any_grant;
    end
  end

  always @(posedge clk) begin
    if (any_grant) begin
      s1_stream_reg <= grant_idx;
      s1_ramrd_reg  <= c_ramrd[grant_idx];
      s1_ridx_reg   <= c_ridx[grant_idx];
      s1_zero_reg   <= c_zero[grant_idx];
      s1_flush_reg  <= c_flush[grant_idx];
      s1_emit_reg   <= c_emit[grant_idx];
      s1_last_reg   <= c_last[grant_idx];
      s1_err_reg    <= c_err[grant_idx];
      s1_chfree_reg <= c_chfree[grant_idx];
      s1_rot_reg    <= c_rot[grant_idx];
      s1_fill_reg   <= c_fill[grant_idx];
      s1_hi_reg     <= c_hi[grant_idx];
      s1_tag_reg    <= c_tag[grant_idx];
      s1_chidx_reg  <= c_chidx[grant_idx];
    end
  end

  // S2: the slot of the ROB data on rd_data in this cycle.
  reg              s2_valid_reg;
  reg [       2:0] s2_stream_reg;
  reg              s2_zero_reg;
  reg              s2_flush_reg;
  reg              s2_emit_reg;
  reg              s2_last_reg;
  reg              s2_err_reg;
  reg [LANE_W-1:0] s2_rot_reg;
  reg [LANE_W-1:0] s2_fill_reg;
  reg [  LANE_W:0] s2_hi_reg;
  reg [       7:0] s2_tag_reg;

  always @(posedge clk) begin
    if (rst) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_adv;
    end
  end

  always @(posedge clk) begin
    if (s1_adv) begin
      s2_stream_reg <= s1_stream_reg;
      s2_zero_reg   <= s1_zero_reg;
      s2_flush_reg  <= s1_flush_reg;
      s2_emit_reg   <= s1_emit_reg;
      s2_last_reg   <= s1_last_reg;
      s2_err_reg    <= s1_err_reg;
      s2_rot_reg    <= s1_rot_reg;
      s2_fill_reg   <= s1_fill_reg;
      s2_hi_reg     <= s1_hi_reg;
      s2_tag_reg    <= s1_tag_reg;
    end
  end

  assign rd_valid       = s1_valid_reg && s1_ramrd_reg;
  assign rd_idx         = s1_ridx_reg;
  assign ch_free_valid  = s1_adv && s1_chfree_reg;
  assign ch_free_idx    = s1_chidx_reg;
  assign ch_free_stream = s1_stream_reg;

  assign p_valid        = s2_valid_reg;
  assign p_rot          = s2_rot_reg;
  assign p_stream       = s2_stream_reg;
  assign p_zero         = s2_zero_reg;
  assign p_flush        = s2_flush_reg;
  assign p_emit         = s2_emit_reg;
  assign p_fill         = s2_fill_reg;
  assign p_hi           = s2_hi_reg;
  assign p_last         = s2_last_reg;
  assign p_err          = s2_err_reg;
  assign p_tag          = s2_tag_reg;

endmodule
