// omr_ktu_walk: miss queue and walk engine of the key and translation unit.
// Function: misses from the lookup pipeline wait in a miss queue (MISS_DEPTH entries, one per
//   request entry of the unit, so a push never finds it full). The oldest miss becomes a walk
//   while fewer than WALKS walks are in flight; a walk reads a key entry (32 bytes) or one or two
//   page-list entries (8 or 16 bytes) on the DMA read client and assembles the response into
//   one fill: the response's first 256 bits with the miss's reference (client, entry), kind,
//   page index, generation and the DMA error flag.
// Ordering: the DMA read client returns responses in request order, so walks complete in issue
//   order and a FIFO of walk records pairs each response with its walk.
// Latency: a miss pushed in cycle t into an empty queue with a free walk slot is offered on
//   m_dma_rd in cycle t+2; the fill pulses in the cycle after the response's last beat.
// Handshakes: s_miss push without ready (space is guaranteed, checked by the bound checker);
//   m_dma_rd valid/ready; s_dma_rd always ready; m_fill is a one-cycle pulse (no ready).
`include "omr_defs.vh"

module omr_ktu_walk #(
    parameter integer DATA_W     = 512,
    parameter integer WALKS      = 4,
    parameter integer GEN_W      = 4,
    parameter integer REF_W      = 5,
    parameter integer MISS_DEPTH = 32
) (
    input  wire                       clk,             // clock
    input  wire                       rst,             // synchronous reset, active high
    // misses from the lookup pipeline
    input  wire                       s_miss_valid,    // miss to walk
    output wire                       s_miss_ready,    // miss queue space (never low in use)
    input  wire [          REF_W-1:0] s_miss_ref,      // client and entry
    input  wire                       s_miss_page,     // 1: page-list walk, 0: key entry walk
    input  wire                       s_miss_two,      // page walk of two entries
    input  wire [               35:0] s_miss_pidx,     // page index of the first page
    input  wire [    `OMR_ADDR_W-1:0] s_miss_addr,     // DRAM address of the walk
    input  wire [          GEN_W-1:0] s_miss_gen,      // cache generation at the miss
    // DMA read client (context client of the engine)
    output wire                       m_dma_rd_valid,  // read request
    input  wire                       m_dma_rd_ready,  // accepted
    output wire [    `OMR_ADDR_W-1:0] m_dma_rd_addr,   // byte address
    output wire [ `OMR_DMA_LEN_W-1:0] m_dma_rd_len,    // bytes
    output wire [     `OMR_TAG_W-1:0] m_dma_rd_tag,    // tag (constant, in-order responses)
    input  wire                       s_dma_rd_valid,  // response beat
    output wire                       s_dma_rd_ready,  // always ready
    input  wire [         DATA_W-1:0] s_dma_rd_data,   // packed data
    input  wire [     `OMR_TAG_W-1:0] s_dma_rd_tag,    // tag
    input  wire                       s_dma_rd_last,   // last beat of the response
    input  wire                       s_dma_rd_err,    // SLVERR or DECERR
    // completed walk (pulse)
    output wire                       m_fill_valid,    // fill
    output wire [          REF_W-1:0] m_fill_ref,      // client and entry
    output wire                       m_fill_page,     // page-list walk
    output wire                       m_fill_two,      // two page entries
    output wire [               35:0] m_fill_pidx,     // page index of the first page
    output wire [          GEN_W-1:0] m_fill_gen,      // generation at the miss
    output wire [              255:0] m_fill_data,     // first 256 bits of the response
    output wire                       m_fill_err,      // the response carried an AXI error
    // status
    output wire [$clog2(WALKS+1)-1:0] m_walks          // walks in flight
);

  localparam integer PTR_W = $clog2(WALKS);
  localparam integer CNT_W = $clog2(WALKS + 1);
  localparam integer BEATS_KEY = (256 + DATA_W - 1) / DATA_W;
  localparam integer BEAT_W = (BEATS_KEY > 1) ? $clog2(BEATS_KEY) : 1;
  localparam integer CHUNK_W = (DATA_W < 256) ? DATA_W : 256;
  // Miss queue entry: {ref, page, two, pidx, addr, gen}
  localparam integer MQ_W = REF_W + 2 + 36 + `OMR_ADDR_W + GEN_W;
  localparam [`OMR_DMA_LEN_W-1:0] LEN_KEY = `OMR_KEY_BYTES;
  localparam [`OMR_DMA_LEN_W-1:0] LEN_PAGE1 = `OMR_PLE_BYTES;
  localparam [`OMR_DMA_LEN_W-1:0] LEN_PAGE2 = 2 * `OMR_PLE_BYTES;

  generate
    if (WALKS < 2 || WALKS > 8 || (WALKS & (WALKS - 1)) != 0) begin : g_bad_walks
      $error("omr_ktu_walk: WALKS must be a power of two from 2 to 8");
    end
    if (DATA_W != 128 && DATA_W != 256 && DATA_W != 512) begin : g_bad_data_w
      $error("omr_ktu_walk: DATA_W must be 128, 256 or 512");
    end
    if (MISS_DEPTH < 4 || (MISS_DEPTH & (MISS_DEPTH - 1)) != 0) begin : g_bad_miss
      $error("omr_ktu_walk: MISS_DEPTH must be a power of two of at least 4");
    end
  endgenerate

  // -------------------------------------------------------------------------------------------
  // Miss queue
  // -------------------------------------------------------------------------------------------
  wire                            mq_valid;
  wire                            mq_ready;
  wire [                MQ_W-1:0] mq_data;
  wire [$clog2(MISS_DEPTH+1)-1:0] mq_count;

  omr_ram_fifo #(
      .WIDTH(MQ_W),
      .DEPTH(MISS_DEPTH)
  ) u_mq (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_miss_valid),
      .s_ready(s_miss_ready),
      .s_data ({s_miss_ref, s_miss_page, s_miss_two, s_miss_pidx, s_miss_addr, s_miss_gen}),
      .m_valid(mq_valid),
      .m_ready(mq_ready),
      .m_data (mq_data),
      .count  (mq_count)
  );

  wire [      REF_W-1:0] mq_ref = mq_data[MQ_W-1-:REF_W];
  wire                   mq_page = mq_data[MQ_W-REF_W-1];
  wire                   mq_two = mq_data[MQ_W-REF_W-2];
  wire [           35:0] mq_pidx = mq_data[GEN_W+`OMR_ADDR_W+:36];
  wire [`OMR_ADDR_W-1:0] mq_addr = mq_data[GEN_W+:`OMR_ADDR_W];
  wire [      GEN_W-1:0] mq_gen = mq_data[GEN_W-1:0];

  // -------------------------------------------------------------------------------------------
  // Walk records: written when a miss leaves the queue, read at issue and at the response.
  // -------------------------------------------------------------------------------------------
  reg  [      REF_W-1:0] rec_ref                                  [0:WALKS-1];
  reg                    rec_page                                 [0:WALKS-1];
  reg                    rec_two                                  [0:WALKS-1];
  reg  [           35:0] rec_pidx                                 [0:WALKS-1];
  reg  [`OMR_ADDR_W-1:0] rec_addr                                 [0:WALKS-1];
  reg  [      GEN_W-1:0] rec_gen                                  [0:WALKS-1];
  reg  [      PTR_W-1:0] wr_ptr_reg;
  reg  [      PTR_W-1:0] iss_ptr_reg;
  reg  [      PTR_W-1:0] rd_ptr_reg;
  reg  [      CNT_W-1:0] count_reg;
  reg  [      CNT_W-1:0] pend_reg;

  wire                   beat = s_dma_rd_valid;
  wire                   done = beat && s_dma_rd_last;
  wire                   issue = m_dma_rd_valid && m_dma_rd_ready;
  // A walk slot is free: count_reg counts records from the queue pop to the response's end.
  assign mq_ready = (count_reg != WALKS[CNT_W-1:0]);
  wire push = mq_valid && mq_ready;

  always @(posedge clk) begin
    if (push) begin
      rec_ref[wr_ptr_reg]  <= mq_ref;
      rec_page[wr_ptr_reg] <= mq_page;
      rec_two[wr_ptr_reg]  <= mq_two;
      rec_pidx[wr_ptr_reg] <= mq_pidx;
      rec_addr[wr_ptr_reg] <= mq_addr;
      rec_gen[wr_ptr_reg]  <= mq_gen;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      wr_ptr_reg  <= {PTR_W{1'b0}};
      iss_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg  <= {PTR_W{1'b0}};
      count_reg   <= {CNT_W{1'b0}};
      pend_reg    <= {CNT_W{1'b0}};
    end else begin
      if (push) wr_ptr_reg <= wr_ptr_reg + 1'b1;
      if (issue) iss_ptr_reg <= iss_ptr_reg + 1'b1;
      if (done) rd_ptr_reg <= rd_ptr_reg + 1'b1;
      count_reg <= count_reg + {{(CNT_W - 1) {1'b0}}, push} - {{(CNT_W - 1) {1'b0}}, done};
      pend_reg  <= pend_reg + {{(CNT_W - 1) {1'b0}}, push} - {{(CNT_W - 1) {1'b0}}, issue};
    end
  end

  assign m_walks = count_reg;
  assign m_dma_rd_valid = (pend_reg != {CNT_W{1'b0}});
  assign m_dma_rd_addr = rec_addr[iss_ptr_reg];
  assign m_dma_rd_len   = !rec_page[iss_ptr_reg] ? LEN_KEY : (rec_two[iss_ptr_reg] ? LEN_PAGE2 :
      LEN_PAGE1);
  assign m_dma_rd_tag = {`OMR_TAG_W{1'b0}};
  assign s_dma_rd_ready = 1'b1;

  // -------------------------------------------------------------------------------------------
  // Response assembly. Beats are packed from lane 0: beat b carries bytes [b*DATA_W/8 ...];
  // only the first 256 bits of a response are kept.
  // -------------------------------------------------------------------------------------------
  reg [     255:0] asm_reg;
  reg [BEAT_W-1:0] beat_reg;
  reg              err_reg;

  always @(posedge clk) begin
    if (rst) begin
      beat_reg <= {BEAT_W{1'b0}};
      err_reg  <= 1'b0;
    end else if (beat) begin
      // A response longer than the kept part (never, for the lengths used) stays at its last
      // chunk rather than wrapping onto the first.
      if (s_dma_rd_last) beat_reg <= {BEAT_W{1'b0}};
      else if (beat_reg != BEATS_KEY[BEAT_W-1:0] - 1'b1) beat_reg <= beat_reg + 1'b1;
      err_reg <= s_dma_rd_last ? 1'b0 : (err_reg | s_dma_rd_err);
    end
  end

  genvar b;
  generate
    for (b = 0; b < BEATS_KEY; b = b + 1) begin : g_asm
      always @(posedge clk) begin
        if (beat && beat_reg == b[BEAT_W-1:0]) begin
          asm_reg[b*CHUNK_W+:CHUNK_W] <= s_dma_rd_data[CHUNK_W-1:0];
        end
      end
    end
  endgenerate

  // The fill is presented one cycle after the last beat, with the assembled response.
  reg     [255:0] last_data;
  integer         k;
  always @* begin
    last_data = asm_reg;
    for (k = 0; k < BEATS_KEY; k = k + 1) begin
      if (beat_reg == k[BEAT_W-1:0]) last_data[k*CHUNK_W+:CHUNK_W] = s_dma_rd_data[CHUNK_W-1:0];
    end
  end

  reg             fill_valid_reg;
  reg [    255:0] fill_data_reg;
  reg             fill_err_reg;
  reg [REF_W-1:0] fill_ref_reg;
  reg             fill_page_reg;
  reg             fill_two_reg;
  reg [     35:0] fill_pidx_reg;
  reg [GEN_W-1:0] fill_gen_reg;

  always @(posedge clk) begin
    if (rst) fill_valid_reg <= 1'b0;
    else fill_valid_reg <= done;
  end

  always @(posedge clk) begin
    if (done) begin
      fill_data_reg <= last_data;
      fill_err_reg  <= err_reg | s_dma_rd_err;
      fill_ref_reg  <= rec_ref[rd_ptr_reg];
      fill_page_reg <= rec_page[rd_ptr_reg];
      fill_two_reg  <= rec_two[rd_ptr_reg];
      fill_pidx_reg <= rec_pidx[rd_ptr_reg];
      fill_gen_reg  <= rec_gen[rd_ptr_reg];
    end
  end

  assign m_fill_valid = fill_valid_reg;
  assign m_fill_ref   = fill_ref_reg;
  assign m_fill_page  = fill_page_reg;
  assign m_fill_two   = fill_two_reg;
  assign m_fill_pidx  = fill_pidx_reg;
  assign m_fill_gen   = fill_gen_reg;
  assign m_fill_data  = fill_data_reg;
  assign m_fill_err   = fill_err_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  // The response tag is constant (responses return in request order); the response bits beyond
  // the first 256 are not part of an entry; the queue count is not needed.
  wire unused_walk = ^{s_dma_rd_tag, s_dma_rd_data, mq_count};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
