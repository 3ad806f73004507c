// omr_ktu_walk: walk engine of the key and translation unit.
// Function: queues up to WALKS key-entry or page-list reads, issues them on the DMA read client
//   (key entry: 32 bytes at key_base + index*32; page entry: 8 bytes at its list address) and
//   assembles each response into one fill: the entry's first 256 bits (a page entry uses bits
//   [63:0]) with the client, the kind, the key index, the page index and the generation the walk
//   was issued under, and the error flag of the DMA response.
// Handshakes: s_walk valid/ready (ready while fewer than WALKS walks are queued); m_dma_rd
//   valid/ready; s_dma_rd valid/ready (always ready); m_fill is a one-cycle pulse (no ready).
// Ordering: the DMA read client returns responses in request order, so walks complete in the
//   order they were queued and a FIFO of walk records is enough.
`include "omr_defs.vh"

module omr_ktu_walk #(
    parameter integer DATA_W = 512,
    parameter integer WALKS  = 4,
    parameter integer GEN_W  = 4
) (
    input  wire                      clk,
    input  wire                      rst,
    // Walk requests from the lookup pipeline
    input  wire                      s_walk_valid,
    output wire                      s_walk_ready,
    input  wire [               1:0] s_walk_client,
    input  wire                      s_walk_page,
    input  wire [              23:0] s_walk_kidx,
    input  wire [              35:0] s_walk_pidx,
    input  wire [   `OMR_ADDR_W-1:0] s_walk_addr,
    input  wire [         GEN_W-1:0] s_walk_gen,
    // DMA read client (context client of the engine)
    output wire                      m_dma_rd_valid,
    input  wire                      m_dma_rd_ready,
    output wire [   `OMR_ADDR_W-1:0] m_dma_rd_addr,
    output wire [`OMR_DMA_LEN_W-1:0] m_dma_rd_len,
    output wire [    `OMR_TAG_W-1:0] m_dma_rd_tag,
    input  wire                      s_dma_rd_valid,
    output wire                      s_dma_rd_ready,
    input  wire [        DATA_W-1:0] s_dma_rd_data,
    input  wire [    `OMR_TAG_W-1:0] s_dma_rd_tag,
    input  wire                      s_dma_rd_last,
    input  wire                      s_dma_rd_err,
    // Completed walk (pulse)
    output wire                      m_fill_valid,
    output wire [               1:0] m_fill_client,
    output wire                      m_fill_page,
    output wire [              23:0] m_fill_kidx,
    output wire [              35:0] m_fill_pidx,
    output wire [         GEN_W-1:0] m_fill_gen,
    output wire [             255:0] m_fill_data,
    output wire                      m_fill_err
);

  localparam integer PTR_W = (WALKS > 1) ? $clog2(WALKS) : 1;
  localparam integer CNT_W = $clog2(WALKS + 1);
  localparam integer BEATS_KEY = (256 + DATA_W - 1) / DATA_W;
  localparam integer BEAT_W = (BEATS_KEY > 1) ? $clog2(BEATS_KEY) : 1;
  localparam integer CHUNK_W = (DATA_W < 256) ? DATA_W : 256;

  generate
    if (WALKS < 1 || (WALKS & (WALKS - 1)) != 0) begin : g_bad_walks
      $error("omr_ktu_walk: WALKS must be a power of two");
    end
    if (DATA_W != 128 && DATA_W != 256 && DATA_W != 512) begin : g_bad_data_w
      $error("omr_ktu_walk: DATA_W must be 128, 256 or 512");
    end
  endgenerate

  // Walk records
  reg  [            1:0] rec_client                               [0:WALKS-1];
  reg                    rec_page                                 [0:WALKS-1];
  reg  [           23:0] rec_kidx                                 [0:WALKS-1];
  reg  [           35:0] rec_pidx                                 [0:WALKS-1];
  reg  [`OMR_ADDR_W-1:0] rec_addr                                 [0:WALKS-1];
  reg  [      GEN_W-1:0] rec_gen                                  [0:WALKS-1];
  reg  [      PTR_W-1:0] wr_ptr_reg;
  reg  [      PTR_W-1:0] iss_ptr_reg;
  reg  [      PTR_W-1:0] rd_ptr_reg;
  reg  [      CNT_W-1:0] count_reg;
  reg  [      CNT_W-1:0] pend_reg;
  // Response assembly
  reg  [          255:0] asm_reg;
  reg  [     BEAT_W-1:0] beat_reg;
  reg                    err_reg;
  reg                    fill_valid_reg;
  reg  [          255:0] fill_data_reg;
  reg                    fill_err_reg;
  reg  [            1:0] fill_client_reg;
  reg                    fill_page_reg;
  reg  [           23:0] fill_kidx_reg;
  reg  [           35:0] fill_pidx_reg;
  reg  [      GEN_W-1:0] fill_gen_reg;

  wire                   push = s_walk_valid && s_walk_ready;
  wire                   issue = m_dma_rd_valid && m_dma_rd_ready;
  wire                   beat = s_dma_rd_valid;
  wire                   done = beat && s_dma_rd_last;

  assign s_walk_ready   = (count_reg != WALKS[CNT_W-1:0]);
  assign m_dma_rd_valid = (pend_reg != {CNT_W{1'b0}});
  assign m_dma_rd_addr  = rec_addr[iss_ptr_reg];
  assign m_dma_rd_len   = rec_page[iss_ptr_reg] ? `OMR_PLE_BYTES : `OMR_KEY_BYTES;
  assign m_dma_rd_tag   = {`OMR_TAG_W{1'b0}};
  assign s_dma_rd_ready = 1'b1;

  always @(posedge clk) begin
    if (push) begin
      rec_client[wr_ptr_reg] <= s_walk_client;
      rec_page[wr_ptr_reg]   <= s_walk_page;
      rec_kidx[wr_ptr_reg]   <= s_walk_kidx;
      rec_pidx[wr_ptr_reg]   <= s_walk_pidx;
      rec_addr[wr_ptr_reg]   <= s_walk_addr;
      rec_gen[wr_ptr_reg]    <= s_walk_gen;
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

  // Beats are packed from lane 0: beat b carries entry bytes [b*DATA_W/8 ...]. Only the first
  // 256 bits of an entry are kept.
  always @(posedge clk) begin
    if (rst) begin
      beat_reg <= {BEAT_W{1'b0}};
      err_reg  <= 1'b0;
    end else if (beat) begin
      beat_reg <= s_dma_rd_last ? {BEAT_W{1'b0}} : beat_reg + 1'b1;
      err_reg  <= s_dma_rd_last ? 1'b0 : (err_reg | s_dma_rd_err);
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

  // The fill is presented one cycle after the last beat, with the assembled entry.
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
      fill_data_reg   <= last_data;
      fill_err_reg    <= err_reg | s_dma_rd_err;
      fill_client_reg <= rec_client[rd_ptr_reg];
      fill_page_reg   <= rec_page[rd_ptr_reg];
      fill_kidx_reg   <= rec_kidx[rd_ptr_reg];
      fill_pidx_reg   <= rec_pidx[rd_ptr_reg];
      fill_gen_reg    <= rec_gen[rd_ptr_reg];
    end
  end

  assign m_fill_valid  = fill_valid_reg;
  assign m_fill_client = fill_client_reg;
  assign m_fill_page   = fill_page_reg;
  assign m_fill_kidx   = fill_kidx_reg;
  assign m_fill_pidx   = fill_pidx_reg;
  assign m_fill_gen    = fill_gen_reg;
  assign m_fill_data   = fill_data_reg;
  assign m_fill_err    = fill_err_reg;

  // The response tag is constant: responses return in request order.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_rsp = ^{s_dma_rd_tag, s_dma_rd_data};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
