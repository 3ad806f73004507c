// omr_dma_rd_issue: read request arbitration, ROB space reservation and AXI AR issue.
// Function: five read streams (0 descriptor, 1 context cache, 2 key unit, 3 gather request,
//   4 gather response) each split into bursts (omr_dma_split). A burst is eligible only when
//   everything it needs is reserved at grant: a slot in its stream queue, a read ID, and ROB
//   chunks (256 bytes each) for all its beats, within the stream's cap. Weighted round-robin
//   over descriptor, context (round-robin of streams 1 and 2) and gather; inside gather the
//   request stream (3) is eligible only while the response stream (4) has no burst waiting.
//   The issue stage then takes the chunks from the free list one per cycle, writes the chunk
//   list to the ID table, pushes the burst's record to its stream queue and presents AR. A
//   gather fragment marked in error becomes zero bursts: a queue record only, no AR.
// Latency: request to AR valid four cycles at the earliest; one burst per cycle for one-chunk
//   bursts, one per chunk count otherwise.
// Handshakes: s_* valid/ready per stream; AR valid/ready; the other ports are strobes.
// Reservation: a stream that waits for ROB space takes the wait token; while it is held,
//   other streams may only use chunks beyond the holder's need, so a large burst is not
//   starved by small ones. The response stream ignores a token held by the request stream
//   and takes it over when it waits for chunks itself, so freed chunks go to it first.
`include "omr_defs.vh"

module omr_dma_rd_issue #(
    parameter DATA_W     = 512,
    parameter AXI_ID_W   = 6,
    parameter AXI_RD_OUT = 64,
    parameter ROB_BYTES  = 16384
) (
    input  wire                               clk,             // clock
    input  wire                               rst,             // synchronous reset
    // read requests, one per stream
    input  wire [                        4:0] s_valid,         // request offered
    output wire [                        4:0] s_ready,         // request taken
    input  wire [                   5*48-1:0] s_addr,          // first byte address
    input  wire [                   5*13-1:0] s_len,           // length, 1 to 4096
    input  wire [                    5*8-1:0] s_tag,           // client tag
    input  wire [                        4:0] s_first,         // first fragment of packet
    input  wire [                        4:0] s_last,          // last fragment of packet
    input  wire [                        4:0] s_err,           // fragment not to be read
    // weights of descriptor, context and gather, 4 bits each
    input  wire [                       11:0] cfg_weight,      // weights, 0 counts as 1
    // AXI read address channel
    output wire                               m_axi_arvalid,   // address valid
    input  wire                               m_axi_arready,   // address taken
    output wire [               AXI_ID_W-1:0] m_axi_arid,      // read ID
    output wire [                       47:0] m_axi_araddr,    // bus-aligned address
    output wire [                        7:0] m_axi_arlen,     // beats minus one
    // burst record to the stream queues of omr_dma_rd_drain
    output wire                               q_push_valid,    // record pushed
    output wire [                        2:0] q_push_stream,   // stream of the record
    output wire [4*$clog2(ROB_BYTES/256)-1:0] q_push_chunks,   // ROB chunks of the burst
    output wire [       $clog2(DATA_W/8)-1:0] q_push_lane0,    // lane of the first byte
    output wire [                       10:0] q_push_bytes,    // bytes of the burst
    output wire [    $clog2(8192/DATA_W)-1:0] q_push_lastj,    // index of the last beat
    output wire                               q_push_pfirst,   // first burst of a packet
    output wire                               q_push_plast,    // last burst of a packet
    output wire                               q_push_zero,     // zero burst, no ROB data
    output wire [                        7:0] q_push_tag,      // client tag
    input  wire [                        4:0] q_pop,           // a record left a queue
    // read ID table write to omr_dma_rd_rob
    output wire                               idt_wr_valid,    // ID table write
    output wire [     $clog2(AXI_RD_OUT)-1:0] idt_wr_id,       // read ID
    output wire [4*$clog2(ROB_BYTES/256)-1:0] idt_wr_chunks,   // ROB chunks of the burst
    // releases
    input  wire                               id_free_valid,   // read ID released
    input  wire [     $clog2(AXI_RD_OUT)-1:0] id_free_idx,     // released read ID
    input  wire                               ch_free_valid,   // ROB chunk released
    input  wire [  $clog2(ROB_BYTES/256)-1:0] ch_free_idx,     // released chunk
    input  wire [                        2:0] ch_free_stream,  // stream that held it
    // status and events
    output wire [   $clog2(AXI_RD_OUT+1)-1:0] rd_outstanding,  // read bursts outstanding
    output wire                               ev_rob_stall,    // a burst waits for ROB
    output wire                               ev_id_stall,     // a burst waits for an ID
    output wire [                        4:0] ev_grant         // burst granted per stream
);

  localparam NS = 5;
  localparam S_DESC = 0;
  localparam S_CTX = 1;
  localparam S_KTU = 2;
  localparam S_GREQ = 3;
  localparam S_GRSP = 4;
  localparam [2:0] GREQ_IDX = S_GREQ;
  localparam [2:0] GRSP_IDX = S_GRSP;
  localparam KEEP_W = DATA_W / 8;
  localparam LANE_W = $clog2(KEEP_W);
  localparam CHUNK_BYTES = 256;
  localparam CB = CHUNK_BYTES / KEEP_W;
  localparam CBW = $clog2(CB);
  localparam ROB_CHUNKS = ROB_BYTES / CHUNK_BYTES;
  localparam CH_W = $clog2(ROB_CHUNKS);
  localparam CHC_W = CH_W + 1;
  localparam CPB = `OMR_AXI_MAX_BURST_BYTES / CHUNK_BYTES;
  localparam NEED_W = $clog2(CPB) + 1;
  localparam MAX_BEATS = `OMR_AXI_MAX_BURST_BYTES / KEEP_W;
  localparam JB = $clog2(MAX_BEATS);
  localparam BEATS_W = JB + 1;
  localparam RID_W = $clog2(AXI_RD_OUT);
  localparam IDC_W = RID_W + 1;
  localparam QD_SMALL = 16;
  localparam QD_GATHER = (AXI_RD_OUT > 16) ? AXI_RD_OUT : 16;
  localparam QC_W = $clog2(QD_GATHER + 1);
  localparam SIDE_W = 11;
  localparam CAP_ALL = ROB_CHUNKS;
  localparam CAP_PART = ROB_CHUNKS - CPB;

  generate
    if (CB < 2 || ROB_CHUNKS < 2 * CPB) begin : g_bad_sizes
      $error("omr_dma_rd_issue: need DATA_W <= 1024 and ROB_BYTES >= 2048");
    end
    if (AXI_RD_OUT < 2 || AXI_RD_OUT > (1 << AXI_ID_W)) begin : g_bad_rd_out
      $error("omr_dma_rd_issue: AXI_RD_OUT must be 2 to 2**AXI_ID_W");
    end
  endgenerate

  // ------------------------------------------------------------------------------------------
  // Splitters and per-stream burst heads
  // ------------------------------------------------------------------------------------------
  wire [     NS-1:0] sb_valid;
  wire [     NS-1:0] sb_ready;
  wire [       47:0] sb_addr     [0:NS-1];
  wire [       10:0] sb_bytes    [0:NS-1];
  wire [BEATS_W-1:0] sb_beats    [0:NS-1];
  wire [     NS-1:0] sb_first;
  wire [     NS-1:0] sb_last;
  wire [ SIDE_W-1:0] sb_side     [0:NS-1];
  wire [ NEED_W-1:0] need        [0:NS-1];
  wire [     NS-1:0] zero;
  wire [     NS-1:0] cap_ok;
  wire [     NS-1:0] space0;
  wire [     NS-1:0] space_ok;
  wire [     NS-1:0] blocked;
  wire               rsp_pending;
  wire [     NS-1:0] ok;
  wire [     NS-1:0] grant;
  wire [   QC_W-1:0] qcred       [0:NS-1];

  wire [  CHC_W-1:0] chcred;
  wire [  IDC_W-1:0] idcred;
  wire               stage_free;
  reg                tok_v_reg;
  reg                tok_v_next;
  reg  [        2:0] tok_s_reg;
  reg  [        2:0] tok_s_next;
  reg  [ NEED_W-1:0] tok_need;

  genvar s;
  generate
    for (s = 0; s < NS; s = s + 1) begin : g_stream
      localparam [2:0] SIDX = s;
      localparam CAP = (s == S_GRSP) ? CAP_ALL : CAP_PART;
      localparam QD = (s == S_GREQ || s == S_GRSP) ? QD_GATHER : QD_SMALL;
      // Only the bits above the in-chunk beat index count chunks.
      // verilator lint_off UNUSEDSIGNAL
      wire [   JB-1:0] beats_m1;
      // verilator lint_on UNUSEDSIGNAL
      wire [CHC_W-1:0] held_need;
      reg  [CHC_W-1:0] held_reg;
      reg  [CHC_W-1:0] held_next;
      wire [CHC_W-1:0] tok_extra;
      wire [  CHC_W:0] space_need;

      omr_dma_split #(
          .DATA_W    (DATA_W),
          .SIDE_W    (SIDE_W),
          .ZERO_BURST(0)
      ) u_split (
          .clk    (clk),
          .rst    (rst),
          .s_valid(s_valid[s]),
          .s_ready(s_ready[s]),
          .s_addr (s_addr[48*s+:48]),
          .s_len  (s_len[13*s+:13]),
          .s_side ({s_tag[8*s+:8], s_first[s], s_last[s], s_err[s]}),
          .m_valid(sb_valid[s]),
          .m_ready(sb_ready[s]),
          .m_addr (sb_addr[s]),
          .m_bytes(sb_bytes[s]),
          .m_beats(sb_beats[s]),
          .m_first(sb_first[s]),
          .m_last (sb_last[s]),
          .m_side (sb_side[s])
      );

      // Chunks of the burst: ceil(beats / CB). A read burst has 1 to MAX_BEATS beats, so
      // beats - 1 fits in JB bits.
      assign beats_m1 = sb_beats[s][JB-1:0] - 1'b1;
      assign need[s] = {1'b0, beats_m1[JB-1:CBW]} + 1'b1;
      assign zero[s] = sb_side[s][0];
      assign held_need = held_reg + {{(CHC_W - NEED_W) {1'b0}}, need[s]};
      assign cap_ok[s] = (held_need <= CAP[CHC_W-1:0]);
      assign space0[s] = (chcred >= {{(CHC_W - NEED_W) {1'b0}}, need[s]});
      // A token held by the request stream does not hold back the response stream.
      assign tok_extra = (tok_v_reg && (tok_s_reg != SIDX) &&
          !((s == S_GRSP) && (tok_s_reg == GREQ_IDX))) ?
          {{(CHC_W - NEED_W) {1'b0}}, tok_need} : {CHC_W{1'b0}};
      assign space_need = {1'b0, held_need - held_reg} + {1'b0, tok_extra};
      assign space_ok[s] = ({1'b0, chcred} >= space_need);
      assign blocked[s] = sb_valid[s] && !zero[s] && cap_ok[s] && !space0[s];
      // The request stream waits while any response burst waits, whatever that burst waits
      // for, so it never takes chunks, an ID or the issue stage that the response could use.
      assign ok[s] = sb_valid[s] && !((s == S_GREQ) && rsp_pending) && stage_free &&
          (qcred[s] != {QC_W{1'b0}}) &&
          (zero[s] || ((idcred != {IDC_W{1'b0}}) && cap_ok[s] && space_ok[s]));
      assign sb_ready[s] = grant[s];

      // Queue slots of this stream: reserved at grant, returned when the drain pops.
      omr_credit_cnt #(
          .WIDTH(QC_W),
          .INIT (QD)
      ) u_qcred (
          .clk     (clk),
          .rst     (rst),
          .take    (grant[s]),
          .take_amt({{(QC_W - 1) {1'b0}}, 1'b1}),
          .give    (q_pop[s]),
          .give_amt({{(QC_W - 1) {1'b0}}, 1'b1}),
          .avail   (qcred[s])
      );

      // Chunks held by this stream: reserved at grant, released one by one as it drains.
      always @* begin
        held_next = held_reg;
        if (grant[s] && !zero[s]) begin
          held_next = held_next + {{(CHC_W - NEED_W) {1'b0}}, need[s]};
        end
        if (ch_free_valid && (ch_free_stream == SIDX)) begin
          held_next = held_next - 1'b1;
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          held_reg <= {CHC_W{1'b0}};
        end else begin
          held_reg <= held_next;
        end
      end
    end
  endgenerate

  assign rsp_pending = sb_valid[S_GRSP];

  // ------------------------------------------------------------------------------------------
  // Wait token for ROB space
  // ------------------------------------------------------------------------------------------
  integer t;
  always @* begin
    tok_need = need[0];
    for (t = 1; t < NS; t = t + 1) begin
      if (tok_s_reg == t[2:0]) begin
        tok_need = need[t];
      end
    end
  end

  // The holder keeps its head burst until it is granted (a split head does not change), and
  // its cap cannot close meanwhile, since its held count only falls. The higher stream index
  // wins the token, so the gather response stream goes first; a response burst that waits for
  // chunks also takes the token from the request stream, which cannot be granted meanwhile
  // (it waits), so the response stream is then protected from the other streams' small
  // bursts in the same way. The request stream waits for it only while response bursts wait.
  // u is set on every path so that it is not inferred as storage.
  integer u;
  always @* begin
    u          = 0;
    tok_v_next = tok_v_reg;
    tok_s_next = tok_s_reg;
    if (tok_v_reg && (grant[tok_s_reg])) begin
      tok_v_next = 1'b0;
    end else if (tok_v_reg && (tok_s_reg == GREQ_IDX) && blocked[S_GRSP]) begin
      tok_s_next = GRSP_IDX;
    end else if (!tok_v_reg) begin
      for (u = 0; u < NS; u = u + 1) begin
        if (blocked[u]) begin
          tok_v_next = 1'b1;
          tok_s_next = u[2:0];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      tok_v_reg <= 1'b0;
      tok_s_reg <= 3'd0;
    end else begin
      tok_v_reg <= tok_v_next;
      tok_s_reg <= tok_s_next;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Arbitration: WRR over descriptor, context, gather; RR inside context; inside gather the
  // response stream, the request stream only while no response burst waits (rsp_pending).
  // ------------------------------------------------------------------------------------------
  wire [2:0] top_req;
  wire [2:0] top_grant;
  wire [1:0] top_idx;
  wire [1:0] ctx_req;
  wire [1:0] ctx_grant;
  wire       ctx_idx;
  wire       any_grant;

  assign top_req[0] = ok[S_DESC];
  assign top_req[1] = ok[S_CTX] || ok[S_KTU];
  assign top_req[2] = ok[S_GREQ] || ok[S_GRSP];
  assign ctx_req    = {ok[S_KTU], ok[S_CTX]};
  assign any_grant  = |top_grant;

  omr_wrr_arb #(
      .N       (3),
      .WEIGHT_W(4)
  ) u_top_arb (
      .clk      (clk),
      .rst      (rst),
      .req      (top_req),
      .weight   (cfg_weight),
      .grant    (top_grant),
      .grant_idx(top_idx),
      .accept   (any_grant)
  );

  omr_rr_arb #(
      .N(2)
  ) u_ctx_arb (
      .clk      (clk),
      .rst      (rst),
      .req      (ctx_req),
      .grant    (ctx_grant),
      .grant_idx(ctx_idx),
      .accept   (top_grant[1])
  );

  assign grant[S_DESC] = top_grant[0];
  assign grant[S_CTX]  = top_grant[1] && ctx_grant[0];
  assign grant[S_KTU]  = top_grant[1] && ctx_grant[1];
  assign grant[S_GRSP] = top_grant[2] && ok[S_GRSP];
  assign grant[S_GREQ] = top_grant[2] && !ok[S_GRSP];

  // Fields of the granted burst (AND-OR over the one-hot grant).
  reg     [        2:0] gr_stream;
  reg     [       47:0] gr_addr;
  reg     [       10:0] gr_bytes;
  reg     [BEATS_W-1:0] gr_beats;
  reg     [ NEED_W-1:0] gr_need;
  reg                   gr_pfirst;
  reg                   gr_plast;
  reg                   gr_zero;
  reg     [        7:0] gr_tag;

  integer               g;
  always @* begin
    gr_stream = 3'd0;
    gr_addr   = 48'd0;
    gr_bytes  = 11'd0;
    gr_beats  = {BEATS_W{1'b0}};
    gr_need   = {NEED_W{1'b0}};
    gr_pfirst = 1'b0;
    gr_plast  = 1'b0;
    gr_zero   = 1'b0;
    gr_tag    = 8'd0;
    for (g = 0; g < NS; g = g + 1) begin
      if (grant[g]) begin
        gr_stream = gr_stream | g[2:0];
        gr_addr   = gr_addr | sb_addr[g];
        gr_bytes  = gr_bytes | sb_bytes[g];
        gr_beats  = gr_beats | sb_beats[g];
        gr_need   = gr_need | need[g];
        gr_pfirst = gr_pfirst | (sb_first[g] && sb_side[g][2]);
        gr_plast  = gr_plast | (sb_last[g] && sb_side[g][1]);
        gr_zero   = gr_zero | zero[g];
        gr_tag    = gr_tag | sb_side[g][SIDE_W-1:3];
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Reservations: ROB chunks and read IDs
  // ------------------------------------------------------------------------------------------
  omr_credit_cnt #(
      .WIDTH(CHC_W),
      .INIT (ROB_CHUNKS)
  ) u_chcred (
      .clk     (clk),
      .rst     (rst),
      .take    (any_grant && !gr_zero),
      .take_amt({{(CHC_W - NEED_W) {1'b0}}, gr_need}),
      .give    (ch_free_valid),
      .give_amt({{(CHC_W - 1) {1'b0}}, 1'b1}),
      .avail   (chcred)
  );

  omr_credit_cnt #(
      .WIDTH(IDC_W),
      .INIT (AXI_RD_OUT)
  ) u_idcred (
      .clk     (clk),
      .rst     (rst),
      .take    (any_grant && !gr_zero),
      .take_amt({{(IDC_W - 1) {1'b0}}, 1'b1}),
      .give    (id_free_valid),
      .give_amt({{(IDC_W - 1) {1'b0}}, 1'b1}),
      .avail   (idcred)
  );

  // ------------------------------------------------------------------------------------------
  // Issue stage: chunk allocation, ID allocation, AR, queue record
  // ------------------------------------------------------------------------------------------
  wire                ar_valid;
  wire [   RID_W-1:0] ar_id;
  wire [        47:0] ar_addr;
  wire [         7:0] ar_len;
  wire [         7:0] arlen_in;
  reg                 st_valid_reg;
  reg                 st_valid_next;
  reg  [         2:0] st_stream_reg;
  reg  [        47:0] st_addr_reg;
  reg  [        10:0] st_bytes_reg;
  reg  [ BEATS_W-1:0] st_beats_reg;
  reg  [  NEED_W-1:0] st_need_reg;
  reg  [  NEED_W-1:0] st_got_reg;
  reg  [  NEED_W-1:0] st_got_next;
  reg  [    CH_W-1:0] st_chunk_reg   [0:CPB-1];
  reg                 st_pfirst_reg;
  reg                 st_plast_reg;
  reg                 st_zero_reg;
  reg  [         7:0] st_tag_reg;

  wire                ch_alloc_valid;
  wire [    CH_W-1:0] ch_alloc_idx;
  wire                id_alloc_valid;
  wire [   RID_W-1:0] id_alloc_idx;
  wire                pop_chunk;
  wire                alloc_complete;
  wire                ar_free;
  wire                issue;
  wire [CPB*CH_W-1:0] chunks_final;
  wire [ BEATS_W-1:0] st_beats_m1;

  assign pop_chunk = st_valid_reg && !st_zero_reg && (st_got_reg != st_need_reg) && ch_alloc_valid;
  assign alloc_complete = st_zero_reg || (st_got_reg == st_need_reg) ||
      (pop_chunk && (st_got_reg + 1'b1 == st_need_reg));
  assign issue = st_valid_reg && alloc_complete && (st_zero_reg || (ar_free && id_alloc_valid));
  assign stage_free = !st_valid_reg || issue;
  assign st_beats_m1 = st_beats_reg - 1'b1;

  genvar c;
  generate
    for (c = 0; c < CPB; c = c + 1) begin : g_chunk
      localparam [NEED_W-1:0] CIDX = c;
      assign chunks_final[CH_W*c+:CH_W] = (pop_chunk && (st_got_reg == CIDX)) ? ch_alloc_idx :
          st_chunk_reg[c];
      always @(posedge clk) begin
        if (pop_chunk && (st_got_reg == CIDX)) begin
          st_chunk_reg[c] <= ch_alloc_idx;
        end
      end
    end
  endgenerate

  always @* begin
    st_valid_next = st_valid_reg;
    if (any_grant) begin
      st_valid_next = 1'b1;
    end else if (issue) begin
      st_valid_next = 1'b0;
    end
  end

  always @* begin
    st_got_next = st_got_reg;
    if (any_grant) begin
      st_got_next = {NEED_W{1'b0}};
    end else if (pop_chunk) begin
      st_got_next = st_got_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      st_valid_reg <= 1'b0;
      st_got_reg   <= {NEED_W{1'b0}};
    end else begin
      st_valid_reg <= st_valid_next;
      st_got_reg   <= st_got_next;
    end
  end

  always @(posedge clk) begin
    if (any_grant) begin
      st_stream_reg <= gr_stream;
      st_addr_reg   <= gr_addr;
      st_bytes_reg  <= gr_bytes;
      st_beats_reg  <= gr_beats;
      st_need_reg   <= gr_need;
      st_pfirst_reg <= gr_pfirst;
      st_plast_reg  <= gr_plast;
      st_zero_reg   <= gr_zero;
      st_tag_reg    <= gr_tag;
    end
  end

  // The credit counters above decide availability; the lists' own counts are not needed.
  // verilator lint_off UNUSEDSIGNAL
  wire [CHC_W-1:0] chunk_free_count;
  wire             chunk_init_done;
  wire [IDC_W-1:0] id_free_count;
  wire             id_init_done;
  wire [      2:0] unused_idx = {top_idx, ctx_idx};
  // verilator lint_on UNUSEDSIGNAL

  omr_free_list #(
      .DEPTH(ROB_CHUNKS)
  ) u_chunk_fl (
      .clk        (clk),
      .rst        (rst),
      .alloc_valid(ch_alloc_valid),
      .alloc_ready(pop_chunk),
      .alloc_idx  (ch_alloc_idx),
      .free_valid (ch_free_valid),
      .free_idx   (ch_free_idx),
      .free_count (chunk_free_count),
      .init_done  (chunk_init_done)
  );

  omr_free_list #(
      .DEPTH(AXI_RD_OUT)
  ) u_id_fl (
      .clk        (clk),
      .rst        (rst),
      .alloc_valid(id_alloc_valid),
      .alloc_ready(issue && !st_zero_reg),
      .alloc_idx  (id_alloc_idx),
      .free_valid (id_free_valid),
      .free_idx   (id_free_idx),
      .free_count (id_free_count),
      .init_done  (id_init_done)
  );

  // AR output skid buffer: its registered s_ready keeps m_axi_arready out of the grant path.
  localparam AR_W = RID_W + 48 + 8;
  wire [AR_W-1:0] ar_out;

  omr_skid_buf #(
      .WIDTH(AR_W)
  ) u_ar_skid (
      .clk    (clk),
      .rst    (rst),
      .s_valid(issue && !st_zero_reg),
      .s_ready(ar_free),
      .s_data ({id_alloc_idx, st_addr_reg[47:LANE_W], {LANE_W{1'b0}}, arlen_in}),
      .m_valid(ar_valid),
      .m_ready(m_axi_arready),
      .m_data (ar_out)
  );

  assign arlen_in = {{(8 - BEATS_W) {1'b0}}, st_beats_m1};
  assign ar_id    = ar_out[AR_W-1-:RID_W];
  assign ar_addr  = ar_out[55:8];
  assign ar_len   = ar_out[7:0];

  // Outstanding read bursts: counted from the AR handshake to the last R beat.
  localparam OUT_W = $clog2(AXI_RD_OUT + 1);
  reg [OUT_W-1:0] outst_reg;
  reg [OUT_W-1:0] outst_next;

  always @* begin
    outst_next = outst_reg;
    if (ar_valid && m_axi_arready) begin
      outst_next = outst_next + 1'b1;
    end
    if (id_free_valid) begin
      outst_next = outst_next - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      outst_reg <= {OUT_W{1'b0}};
    end else begin
      outst_reg <= outst_next;
    end
  end

  generate
    if (AXI_ID_W > RID_W) begin : g_id_ext
      assign m_axi_arid = {{(AXI_ID_W - RID_W) {1'b0}}, ar_id};
    end else begin : g_id_same
      assign m_axi_arid = ar_id;
    end
  endgenerate

  assign m_axi_arvalid  = ar_valid;
  assign m_axi_araddr   = ar_addr;
  assign m_axi_arlen    = ar_len;

  assign q_push_valid   = issue;
  assign q_push_stream  = st_stream_reg;
  assign q_push_chunks  = chunks_final;
  assign q_push_lane0   = st_addr_reg[LANE_W-1:0];
  assign q_push_bytes   = st_bytes_reg;
  assign q_push_lastj   = st_beats_m1[JB-1:0];
  assign q_push_pfirst  = st_pfirst_reg;
  assign q_push_plast   = st_plast_reg;
  assign q_push_zero    = st_zero_reg;
  assign q_push_tag     = st_tag_reg;

  assign idt_wr_valid   = issue && !st_zero_reg;
  assign idt_wr_id      = id_alloc_idx;
  assign idt_wr_chunks  = chunks_final;

  assign rd_outstanding = outst_reg;
  assign ev_rob_stall   = |(sb_valid & ~zero & ~space0);
  assign ev_id_stall    = |(sb_valid & ~zero) && (idcred == {IDC_W{1'b0}});
  assign ev_grant       = grant;

endmodule
