// omr_ctx_rob: reorder buffer of the context cache: one entry per request in flight.
// Function: CTX_ROB entries in two banks of CTX_ROB/2, each a single-port RAM of write payload
//   (1024-bit data, 128-bit byte mask) with its own free list. Every request but DBG_WAY takes
//   an entry when it is accepted and keeps it until its response; WRITE and INSTALL store their
//   payload in it, so the lookup, the logical queues and the park queues carry only the index.
// Latency: alloc_idx is valid in the cycle of alloc_en (free list head); a read in cycle t
//   returns its payload in t+1 only (the RAMs keep no hold register: E2 takes the payload in
//   that cycle); a freed entry can be allocated again two cycles later.
// Handshakes: alloc_ok is high when both banks have a free entry; the caller allocates only
//   then. One allocation, one read and one free per cycle.
// Hazards: a payload write and a payload read in one cycle always use different banks: the
//   write goes to the bank the read does not use. Other allocations take the emptier bank.
// Reset: the free lists sweep their indices after reset; alloc_ok stays low until both are
//   full (CTX_ROB/2 cycles). RAM contents are never read before written.
`include "omr_defs.vh"

module omr_ctx_rob #(
    parameter ROB_W = 8
) (
    input  wire                       clk,          // clock
    input  wire                       rst,          // synchronous reset, active high
    // allocation (arbitration stage)
    output wire                       alloc_ok,     // both banks have a free entry
    input  wire                       alloc_en,     // allocate an entry
    input  wire                       alloc_wr,     // and write the payload into it
    input  wire [`OMR_CTX_LINE_W-1:0] alloc_wdata,  // payload data
    input  wire [`OMR_CTX_MASK_W-1:0] alloc_wmask,  // payload byte mask
    output wire [          ROB_W-1:0] alloc_idx,    // the entry
    // payload read (execute E1, data in E2)
    input  wire                       rd_en,        // read a payload
    input  wire [          ROB_W-1:0] rd_idx,       // entry
    output wire [`OMR_CTX_LINE_W-1:0] rd_wdata,     // payload data, next cycle
    output wire [`OMR_CTX_MASK_W-1:0] rd_wmask,     // payload mask, next cycle
    // release (execute E2)
    input  wire                       free_en,      // release an entry
    input  wire [          ROB_W-1:0] free_idx      // entry
);

  localparam LINE_W = `OMR_CTX_LINE_W;
  localparam MASK_W = `OMR_CTX_MASK_W;
  localparam PAY_W = LINE_W + MASK_W;
  localparam BK_W = ROB_W - 1;
  localparam BK_DEPTH = 1 << BK_W;

  generate
    if (ROB_W < 3) begin : g_bad_rob_w
      $error("omr_ctx_rob: at least 8 entries");
    end
  endgenerate

  wire [      1:0] fl_valid;
  wire [ BK_W-1:0] fl_idx      [0:1];
  wire [   BK_W:0] fl_count    [0:1];
  wire             bank;
  wire             rd_bank;
  reg              rd_bank_reg;
  wire [PAY_W-1:0] bank_rdata  [0:1];

  assign rd_bank   = rd_idx[ROB_W-1];
  // A payload write avoids the bank read in this cycle; otherwise take the emptier bank.
  assign bank      = (alloc_wr && rd_en) ? !rd_bank : (fl_count[1] > fl_count[0]);
  assign alloc_ok  = &fl_valid;
  assign alloc_idx = {bank, bank ? fl_idx[1] : fl_idx[0]};

  genvar g;
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_bank
      wire mine;
      wire wr_g;
      wire rd_g;
      // Without OMR_ASAP7 every index is taken; init_done only matters to the bound checker.
      /* verilator lint_off UNUSEDSIGNAL */
      wire init_done_g;
      /* verilator lint_on UNUSEDSIGNAL */

      assign mine = (bank == g[0]);
      assign wr_g = alloc_en && alloc_wr && mine;
      assign rd_g = rd_en && (rd_bank == g[0]);

      omr_free_list #(
          .DEPTH(BK_DEPTH)
      ) u_free_list (
          .clk        (clk),
          .rst        (rst),
          .alloc_valid(fl_valid[g]),
          .alloc_ready(alloc_en && mine),
          .alloc_idx  (fl_idx[g]),
          .free_valid (free_en && (free_idx[ROB_W-1] == g[0])),
          .free_idx   (free_idx[BK_W-1:0]),
          .free_count (fl_count[g]),
          .init_done  (init_done_g)
      );

      omr_ram_1rw #(
          .WIDTH(PAY_W),
          .DEPTH(BK_DEPTH),
          .LANES(1),
          .HOLD (0)
      ) u_pay_ram (
          .clk  (clk),
          .en   (wr_g || rd_g),
          .we   (wr_g),
          .wmask(1'b1),
          .addr (wr_g ? fl_idx[g] : rd_idx[BK_W-1:0]),
          .wdata({alloc_wmask, alloc_wdata}),
          .rdata(bank_rdata[g])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (rd_en) begin
      rd_bank_reg <= rd_bank;
    end
  end

  assign rd_wdata = rd_bank_reg ? bank_rdata[1][LINE_W-1:0] : bank_rdata[0][LINE_W-1:0];
  assign rd_wmask = rd_bank_reg ? bank_rdata[1][LINE_W+:MASK_W] : bank_rdata[0][LINE_W+:MASK_W];

endmodule
