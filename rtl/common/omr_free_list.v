// omr_free_list: allocator of the indices 0 .. DEPTH-1.
// Function: a FIFO of free indices (omr_sync_fifo for DEPTH <= FLOP_DEPTH, otherwise
//   omr_ram_fifo), filled after reset by a sweep that writes 0 .. DEPTH-1, one per cycle. No
//   priority encoder over the index space: allocation takes the FIFO head.
// Latency: after rst falls, init_done and alloc_valid rise after about DEPTH cycles. A freed
//   index can be allocated again one cycle later at the earliest (FIFO latency). free_count is
//   registered and counts a free or an allocation one cycle later.
// Handshakes: alloc_valid/alloc_ready/alloc_idx is a channel (alloc_idx registered, stable
//   while alloc_valid waits). free_valid/free_idx has no ready: one free per cycle is always
//   taken, since at most DEPTH indices exist. Freeing a free index, or freeing before
//   init_done, is a caller error caught by the bound checker.
// Reset: rst empties the list and restarts the sweep.
module omr_free_list #(
    parameter DEPTH      = 64,
    parameter FLOP_DEPTH = 16
) (
    input  wire                       clk,          // clock
    input  wire                       rst,          // synchronous reset, active high
    // allocation
    output wire                       alloc_valid,  // a free index is offered
    input  wire                       alloc_ready,  // the offered index is taken
    output wire [  $clog2(DEPTH)-1:0] alloc_idx,    // offered index (registered)
    // release
    input  wire                       free_valid,   // return free_idx to the list
    input  wire [  $clog2(DEPTH)-1:0] free_idx,     // index returned
    // status
    output wire [$clog2(DEPTH+1)-1:0] free_count,   // free indices held
    output wire                       init_done     // the reset sweep has finished
);

  localparam IDX_W = $clog2(DEPTH);

  generate
    if (DEPTH < 2) begin : g_bad_depth
      $error("omr_free_list: DEPTH must be at least 2");
    end
    if (FLOP_DEPTH < 1) begin : g_bad_flop_depth
      $error("omr_free_list: FLOP_DEPTH must be at least 1");
    end
  endgenerate

  reg  [IDX_W-1:0] sweep_idx_reg;
  reg              init_done_reg;
  reg              init_done_next;

  wire             fifo_s_valid;
  wire [IDX_W-1:0] fifo_s_data;
  wire             fifo_m_valid;
  wire             fifo_m_ready;
  // The FIFO holds DEPTH entries and at most DEPTH indices exist, so it never refuses a free;
  // only the bound checker reads its ready.
  /* verilator lint_off UNUSEDSIGNAL */
  wire             fifo_s_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // The sweep writes one index per cycle; the FIFO holds DEPTH entries, so it is never full
  // during the sweep and the sweep takes exactly DEPTH cycles.
  always @* begin
    init_done_next = init_done_reg;
    if (!init_done_reg && (sweep_idx_reg == DEPTH[IDX_W-1:0] - 1'b1)) begin
      init_done_next = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      sweep_idx_reg <= {IDX_W{1'b0}};
      init_done_reg <= 1'b0;
    end else begin
      if (!init_done_reg) begin
        sweep_idx_reg <= sweep_idx_reg + 1'b1;
      end
      init_done_reg <= init_done_next;
    end
  end

  assign fifo_s_valid = init_done_reg ? free_valid : 1'b1;
  assign fifo_s_data  = init_done_reg ? free_idx : sweep_idx_reg;
  assign fifo_m_ready = init_done_reg && alloc_ready;

  generate
    if (DEPTH <= FLOP_DEPTH) begin : g_flop
      omr_sync_fifo #(
          .WIDTH(IDX_W),
          .DEPTH(DEPTH)
      ) u_fifo (
          .clk    (clk),
          .rst    (rst),
          .s_valid(fifo_s_valid),
          .s_ready(fifo_s_ready),
          .s_data (fifo_s_data),
          .m_valid(fifo_m_valid),
          .m_ready(fifo_m_ready),
          .m_data (alloc_idx),
          .count  (free_count)
      );
    end else begin : g_ram
      omr_ram_fifo #(
          .WIDTH(IDX_W),
          .DEPTH(DEPTH)
      ) u_fifo (
          .clk    (clk),
          .rst    (rst),
          .s_valid(fifo_s_valid),
          .s_ready(fifo_s_ready),
          .s_data (fifo_s_data),
          .m_valid(fifo_m_valid),
          .m_ready(fifo_m_ready),
          .m_data (alloc_idx),
          .count  (free_count)
      );
    end
  endgenerate

  assign alloc_valid = init_done_reg && fifo_m_valid;
  assign init_done   = init_done_reg;

endmodule
