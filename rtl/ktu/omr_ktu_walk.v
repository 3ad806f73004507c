// omr_ktu_walk: miss queue and walk engine of the key and translation unit.
// Function: misses from the lookup pipeline wait in a miss queue (MISS_DEPTH entries, one per
//   request entry of the unit, so a push never finds it full). The oldest miss becomes a walk
//   while fewer than WALKS walks are in flight; a walk reads a key entry (32 bytes) or one or two
//   page-list entries (8 or 16 bytes) on the DMA read client and assembles the response into
//   one fill: the response's first 256 bits with the miss's reference (client, entry), kind,
//   page index, generation and the DMA error flag. A key miss of a key that is being walked or
//   among the last RECENT key fills parks (PARK entries) until that key's fill and returns to
//   the pipeline as a retry (a lookup again); a miss of a retry is always walked, so every
//   request completes.
// Ordering: the DMA read client returns responses in request order, so walks complete in issue
//   order and a FIFO of walk records pairs each response with its walk.
// Latency: a miss pushed in cycle t into an empty queue with a free walk slot is offered on
//   m_dma_rd in cycle t+2; the fill pulses in the cycle after the response's last beat.
// Handshakes: s_miss push without ready (space is guaranteed, checked by the bound checker);
//   m_rty valid/ready;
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
    input  wire [               23:0] s_miss_kidx,     // key index
    input  wire                       s_miss_rty,      // miss of a retry: walk it
    // retries to the lookup pipeline
    output wire                       m_rty_valid,     // retry
    input  wire                       m_rty_ready,     // taken
    output wire [          REF_W-1:0] m_rty_ref,       // client and entry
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
  // Miss queue entry: {rty, kidx, ref, page, two, pidx, addr, gen}
  localparam integer MQ_W = 1 + 24 + REF_W + 2 + 36 + `OMR_ADDR_W + GEN_W;
  localparam integer RECENT = 4;
  localparam integer PARK = 4;
  localparam integer PARK_W = 2;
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
      .clk(clk),
      .rst(rst),
      .s_valid(s_miss_valid),
      .s_ready(s_miss_ready),
      .s_data({
        s_miss_rty,
        s_miss_kidx,
        s_miss_ref,
        s_miss_page,
        s_miss_two,
        s_miss_pidx,
        s_miss_addr,
        s_miss_gen
      }),
      .m_valid(mq_valid),
      .m_ready(mq_ready),
      .m_data(mq_data),
      .count(mq_count)
  );

  wire                      mq_rty = mq_data[MQ_W-1];
  wire    [           23:0] mq_kidx = mq_data[MQ_W-2-:24];
  wire    [      REF_W-1:0] mq_ref = mq_data[MQ_W-26-:REF_W];
  wire                      mq_page = mq_data[MQ_W-26-REF_W];
  wire                      mq_two = mq_data[MQ_W-27-REF_W];
  wire    [           35:0] mq_pidx = mq_data[GEN_W+`OMR_ADDR_W+:36];
  wire    [`OMR_ADDR_W-1:0] mq_addr = mq_data[GEN_W+:`OMR_ADDR_W];
  wire    [      GEN_W-1:0] mq_gen = mq_data[GEN_W-1:0];

  // -------------------------------------------------------------------------------------------
  // Walk records: written when a miss leaves the queue, read at issue and at the response.
  // -------------------------------------------------------------------------------------------
  reg     [      REF_W-1:0] rec_ref                                     [ 0:WALKS-1];
  reg     [           23:0] rec_kidx                                    [ 0:WALKS-1];
  reg                       rec_page                                    [ 0:WALKS-1];
  reg                       rec_two                                     [ 0:WALKS-1];
  reg     [           35:0] rec_pidx                                    [ 0:WALKS-1];
  reg     [`OMR_ADDR_W-1:0] rec_addr                                    [ 0:WALKS-1];
  reg     [      GEN_W-1:0] rec_gen                                     [ 0:WALKS-1];
  reg     [      PTR_W-1:0] wr_ptr_reg;
  reg     [      PTR_W-1:0] iss_ptr_reg;
  reg     [      PTR_W-1:0] rd_ptr_reg;
  reg     [      CNT_W-1:0] count_reg;
  reg     [      CNT_W-1:0] pend_reg;

  wire                      beat = s_dma_rd_valid;
  wire                      done = beat && s_dma_rd_last;
  wire                      issue = m_dma_rd_valid && m_dma_rd_ready;
  // Fill output registers
  reg                       fill_valid_reg;
  reg     [          255:0] fill_data_reg;
  reg                       fill_err_reg;
  reg     [      REF_W-1:0] fill_ref_reg;
  reg     [           23:0] fill_kidx_reg;
  reg                       fill_page_reg;
  reg                       fill_two_reg;
  reg     [           35:0] fill_pidx_reg;
  reg     [      GEN_W-1:0] fill_gen_reg;

  // Key misses of a key that is being walked or was just filled are not walked again: they
  // park in one of PARK entries until that key's fill, then return to the pipeline as retries.
  reg     [      WALKS-1:0] rec_live_reg;
  reg     [     RECENT-1:0] rcv_reg;
  reg     [           23:0] rck_reg                                     [0:RECENT-1];
  reg     [       PARK-1:0] pk_valid_reg;
  reg     [       PARK-1:0] pk_ready_reg;
  reg     [           23:0] pk_kidx_reg                                 [  0:PARK-1];
  reg     [      REF_W-1:0] pk_ref_reg                                  [  0:PARK-1];
  reg                       hit_recent;
  reg                       hit_walk;
  integer                   r;
  // Any key fill wakes the misses parked on its key (an errored fill too: the retry then walks).
  wire                      key_done = fill_valid_reg && !fill_page_reg;
  // A key fill without error joins the recent list; the fill of this cycle counts as recent.
  wire                      key_fill = key_done && !fill_err_reg;
  always @* begin
    hit_recent = key_fill && (fill_kidx_reg == mq_kidx);
    for (r = 0; r < RECENT; r = r + 1) begin
      if (rcv_reg[r] && rck_reg[r] == mq_kidx) hit_recent = 1'b1;
    end
  end
  always @* begin
    hit_walk = 1'b0;
    for (r = 0; r < WALKS; r = r + 1) begin
      if (rec_live_reg[r] && !rec_page[r] && rec_kidx[r] == mq_kidx) hit_walk = 1'b1;
    end
  end

  // Free park entry (lowest index) and the retry to offer (lowest ready entry)
  reg [PARK_W-1:0] pk_free_idx;
  reg [PARK_W-1:0] pk_rty_idx;
  always @* begin
    pk_free_idx = {PARK_W{1'b0}};
    for (r = PARK - 1; r >= 0; r = r - 1) begin
      if (!pk_valid_reg[r]) pk_free_idx = r[PARK_W-1:0];
    end
  end
  always @* begin
    pk_rty_idx = {PARK_W{1'b0}};
    for (r = PARK - 1; r >= 0; r = r - 1) begin
      if (pk_ready_reg[r]) pk_rty_idx = r[PARK_W-1:0];
    end
  end

  wire pk_full = &pk_valid_reg;
  // A miss of a retry is always walked, so a request is retried at most once.
  wire to_park = !mq_page && !mq_rty && (hit_recent || hit_walk) && !pk_full;
  // A walk slot is free: count_reg counts records from the queue pop to the response's end.
  wire walk_free = (count_reg != WALKS[CNT_W-1:0]);
  assign mq_ready = to_park || walk_free;
  wire push = mq_valid && walk_free && !to_park;
  wire park = mq_valid && to_park;
  wire rty_take = m_rty_valid && m_rty_ready;

  assign m_rty_valid = |pk_ready_reg;
  assign m_rty_ref   = pk_ref_reg[pk_rty_idx];

  // Park entries: valid from the park to the retry's acceptance; ready once the key is filled
  // (at once when the fill is already recent).
  integer e;
  always @(posedge clk) begin
    if (rst) begin
      pk_valid_reg <= {PARK{1'b0}};
      pk_ready_reg <= {PARK{1'b0}};
    end else begin
      for (e = 0; e < PARK; e = e + 1) begin
        if (key_done && pk_valid_reg[e] && pk_kidx_reg[e] == fill_kidx_reg) begin
          pk_ready_reg[e] <= 1'b1;
        end
      end
      if (rty_take) begin
        pk_valid_reg[pk_rty_idx] <= 1'b0;
        pk_ready_reg[pk_rty_idx] <= 1'b0;
      end
      if (park) begin
        pk_valid_reg[pk_free_idx] <= 1'b1;
        pk_ready_reg[pk_free_idx] <= hit_recent;
      end
    end
  end
  always @(posedge clk) begin
    if (park) begin
      pk_kidx_reg[pk_free_idx] <= mq_kidx;
      pk_ref_reg[pk_free_idx]  <= mq_ref;
    end
  end

  always @(posedge clk) begin
    if (push) begin
      rec_ref[wr_ptr_reg]  <= mq_ref;
      rec_kidx[wr_ptr_reg] <= mq_kidx;
      rec_page[wr_ptr_reg] <= mq_page;
      rec_two[wr_ptr_reg]  <= mq_two;
      rec_pidx[wr_ptr_reg] <= mq_pidx;
      rec_addr[wr_ptr_reg] <= mq_addr;
      rec_gen[wr_ptr_reg]  <= mq_gen;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      wr_ptr_reg   <= {PTR_W{1'b0}};
      iss_ptr_reg  <= {PTR_W{1'b0}};
      rd_ptr_reg   <= {PTR_W{1'b0}};
      count_reg    <= {CNT_W{1'b0}};
      pend_reg     <= {CNT_W{1'b0}};
      rec_live_reg <= {WALKS{1'b0}};
    end else begin
      // A record is live from its push to its response's last beat (the same record cannot be
      // pushed and retired in one cycle: the push needs a free slot).
      if (done) rec_live_reg[rd_ptr_reg] <= 1'b0;
      if (push) rec_live_reg[wr_ptr_reg] <= 1'b1;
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


  always @(posedge clk) begin
    if (rst) fill_valid_reg <= 1'b0;
    else fill_valid_reg <= done;
  end

  always @(posedge clk) begin
    if (done) begin
      fill_data_reg <= last_data;
      fill_err_reg  <= err_reg | s_dma_rd_err;
      fill_ref_reg  <= rec_ref[rd_ptr_reg];
      fill_kidx_reg <= rec_kidx[rd_ptr_reg];
      fill_page_reg <= rec_page[rd_ptr_reg];
      fill_two_reg  <= rec_two[rd_ptr_reg];
      fill_pidx_reg <= rec_pidx[rd_ptr_reg];
      fill_gen_reg  <= rec_gen[rd_ptr_reg];
    end
  end

  // The recent list takes each key fill without error (installed or not: a retry that misses
  // again is walked).
  integer i;
  always @(posedge clk) begin
    if (rst) begin
      rcv_reg <= {RECENT{1'b0}};
    end else if (key_fill) begin
      rcv_reg <= {rcv_reg[RECENT-2:0], 1'b1};
    end
  end
  always @(posedge clk) begin
    if (key_fill) begin
      rck_reg[0] <= fill_kidx_reg;
      for (i = 1; i < RECENT; i = i + 1) rck_reg[i] <= rck_reg[i-1];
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
