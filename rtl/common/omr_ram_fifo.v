// omr_ram_fifo: synchronous FIFO with its storage in an omr_ram_1r1w.
// Function: the ports of omr_sync_fifo. Entries wait in the RAM; a two-entry output stage of
//   flops holds the prefetched head so that m_valid and m_data are registered. While the RAM
//   is empty, a written word bypasses the RAM into the output stage.
// Latency: SYNC_TIMING = 0 (default): one cycle from s_ to m_ on the bypass path, three through
//   the RAM (write, read, output register); the output stage is an omr_sync_fifo, so a word
//   bypasses only when no read is in flight and the stage had room in the previous cycle.
//   SYNC_TIMING = 1: the output stage takes a RAM word and a bypassed word in one cycle and
//   counts this cycle's pop, so the two oldest words are always in it; s_ready, m_valid,
//   m_data and count then follow, cycle for cycle, those of an omr_sync_fifo of the same DEPTH
//   driven alike. One push and one pop per cycle are sustained on every path.
// Handshakes: s_valid/s_ready in, m_valid/m_ready out; s_ready, m_valid, m_data and count are
//   registers. A RAM read is issued only when the output stage will have room for its data in
//   the next cycle, counting the read in flight and this cycle's pop, so the output stage never
//   refuses a word. This makes the RAM read enable (and, with SYNC_TIMING = 1, the bypass)
//   depend on m_ready in the same cycle.
// Reset: rst empties the FIFO; RAM contents are not reset and never read before written.
// RAM_HOLD: the RAM's HOLD parameter. The RAM's data is taken only in the cycle after its read,
//   so 0 (no hold register in the macro tiling) is always safe; 1, the default, keeps it.
//   FLOP_MAX_BITS: the RAM's flop threshold (omr_ram_1r1w; its default, 1024, by default).
module omr_ram_fifo #(
    parameter WIDTH         = 32,
    parameter DEPTH         = 64,
    parameter RAM_HOLD      = 1,
    parameter SYNC_TIMING   = 0,
    parameter FLOP_MAX_BITS = 1024
) (
    input  wire                       clk,      // clock
    input  wire                       rst,      // synchronous reset, active high
    // write side
    input  wire                       s_valid,  // write request
    output wire                       s_ready,  // space available (registered)
    input  wire [          WIDTH-1:0] s_data,   // write data
    // read side
    output wire                       m_valid,  // head entry valid (registered)
    input  wire                       m_ready,  // head entry taken
    output wire [          WIDTH-1:0] m_data,   // head entry (registered)
    // status
    output wire [$clog2(DEPTH+1)-1:0] count     // entries held, RAM and output together
);

  localparam CNT_W = $clog2(DEPTH + 1);
  localparam PTR_W = $clog2(DEPTH);
  localparam OUT_DEPTH = 2;
  localparam OUT_CNT_W = $clog2(OUT_DEPTH + 1);

  generate
    if (WIDTH < 1) begin : g_bad_width
      $error("omr_ram_fifo: WIDTH must be at least 1");
    end
    if (DEPTH < 4) begin : g_bad_depth
      $error("omr_ram_fifo: DEPTH must be at least 4");
    end
    if (SYNC_TIMING != 0 && SYNC_TIMING != 1) begin : g_bad_sync_timing
      $error("omr_ram_fifo: SYNC_TIMING must be 0 or 1");
    end
  endgenerate

  reg  [    CNT_W-1:0] count_reg;
  reg  [    CNT_W-1:0] count_next;
  reg                  ready_reg;
  reg  [    CNT_W-1:0] ram_cnt_reg;
  reg  [    CNT_W-1:0] ram_cnt_next;
  reg                  rd_inflight_reg;
  reg  [    PTR_W-1:0] wr_ptr_reg;
  reg  [    PTR_W-1:0] wr_ptr_next;
  reg  [    PTR_W-1:0] rd_ptr_reg;
  reg  [    PTR_W-1:0] rd_ptr_next;

  wire                 push;
  wire                 pop;
  wire                 bypass;
  wire                 ram_write;
  wire                 ram_read;
  wire                 ram_empty;
  wire [    WIDTH-1:0] ram_rdata;
  wire                 out_s_valid;
  wire                 out_s_ready;
  wire [    WIDTH-1:0] out_s_data;
  wire [OUT_CNT_W-1:0] out_count;
  wire [OUT_CNT_W+1:0] out_next_occ;

  assign push = s_valid && ready_reg;
  assign pop = m_valid && m_ready;
  assign ram_empty = (ram_cnt_reg == {CNT_W{1'b0}});

  // Output stage occupancy in the next cycle before this cycle's RAM read lands:
  // held entries plus the word arriving now, minus the pop.
  assign out_next_occ = {2'b00, out_count} + {{(OUT_CNT_W + 1) {1'b0}}, rd_inflight_reg} -
      {{(OUT_CNT_W + 1) {1'b0}}, pop};

  // The bypass keeps order: it is used only when nothing older is in the RAM (nor, with
  // SYNC_TIMING = 0, in flight).
  generate
    if (SYNC_TIMING != 0) begin : g_bypass_sync
      assign bypass = push && ram_empty && (out_next_occ < OUT_DEPTH);
    end else begin : g_bypass
      assign bypass = push && ram_empty && !rd_inflight_reg && out_s_ready;
    end
  endgenerate
  assign ram_write = push && !bypass;
  assign ram_read  = !ram_empty && (out_next_occ < OUT_DEPTH);

  always @* begin
    count_next = count_reg;
    if (push && !pop) begin
      count_next = count_reg + 1'b1;
    end else if (pop && !push) begin
      count_next = count_reg - 1'b1;
    end
  end

  always @* begin
    ram_cnt_next = ram_cnt_reg;
    if (ram_write && !ram_read) begin
      ram_cnt_next = ram_cnt_reg + 1'b1;
    end else if (ram_read && !ram_write) begin
      ram_cnt_next = ram_cnt_reg - 1'b1;
    end
  end

  // Pointers wrap at DEPTH, which need not be a power of two.
  always @* begin
    wr_ptr_next = wr_ptr_reg;
    if (ram_write) begin
      wr_ptr_next = (wr_ptr_reg == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
    end
  end

  always @* begin
    rd_ptr_next = rd_ptr_reg;
    if (ram_read) begin
      rd_ptr_next = (rd_ptr_reg == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      count_reg       <= {CNT_W{1'b0}};
      ready_reg       <= 1'b1;
      ram_cnt_reg     <= {CNT_W{1'b0}};
      rd_inflight_reg <= 1'b0;
      wr_ptr_reg      <= {PTR_W{1'b0}};
      rd_ptr_reg      <= {PTR_W{1'b0}};
    end else begin
      count_reg       <= count_next;
      ready_reg       <= (count_next != DEPTH[CNT_W-1:0]);
      ram_cnt_reg     <= ram_cnt_next;
      rd_inflight_reg <= ram_read;
      wr_ptr_reg      <= wr_ptr_next;
      rd_ptr_reg      <= rd_ptr_next;
    end
  end

  // A read never targets the address written in the same cycle: the read address holds an
  // entry written in an earlier cycle, and the write address is free.
  omr_ram_1r1w #(
      .WIDTH        (WIDTH),
      .DEPTH        (DEPTH),
      .LANES        (1),
      .FLOP_MAX_BITS(FLOP_MAX_BITS),
      .HOLD         (RAM_HOLD)
  ) u_ram (
      .clk    (clk),
      .wr_en  (ram_write),
      .wr_mask(1'b1),
      .wr_addr(wr_ptr_reg),
      .wr_data(s_data),
      .rd_en  (ram_read),
      .rd_addr(rd_ptr_reg),
      .rd_data(ram_rdata)
  );

  assign out_s_valid = bypass || rd_inflight_reg;
  assign out_s_data  = rd_inflight_reg ? ram_rdata : s_data;

  generate
    if (SYNC_TIMING != 0) begin : g_out_sync
      // Two registers, head first. In one cycle the stage loses its head (pop) and takes, in
      // this order, the RAM word read in the previous cycle and the bypassed word; the reads
      // and the bypass are issued only against room counted with the pop (out_next_occ), so
      // the words fit.
      reg  [    WIDTH-1:0] out0_reg;
      reg  [    WIDTH-1:0] out1_reg;
      reg  [OUT_CNT_W-1:0] out_cnt_reg;
      wire [OUT_CNT_W-1:0] kept;
      wire                 two_in;
      wire [OUT_CNT_W-1:0] out_cnt_next;
      wire [    WIDTH-1:0] kept0;

      assign kept = out_cnt_reg - {{(OUT_CNT_W - 1) {1'b0}}, pop};
      assign kept0 = pop ? out1_reg : out0_reg;
      assign two_in = rd_inflight_reg && bypass;
      assign out_cnt_next = kept + {{(OUT_CNT_W - 1) {1'b0}}, out_s_valid} +
          {{(OUT_CNT_W - 1) {1'b0}}, two_in};

      always @(posedge clk) begin
        if (rst) begin
          out_cnt_reg <= {OUT_CNT_W{1'b0}};
        end else begin
          out_cnt_reg <= out_cnt_next;
        end
      end

      // Slot 0: the word kept from slot 1, else the first arriving word; slot 1: the word
      // after it.
      always @(posedge clk) begin
        if (kept != {OUT_CNT_W{1'b0}}) begin
          out0_reg <= kept0;
        end else if (out_s_valid) begin
          out0_reg <= out_s_data;
        end
      end

      always @(posedge clk) begin
        if (kept != {OUT_CNT_W{1'b0}} && out_s_valid) begin
          out1_reg <= out_s_data;
        end else if (two_in) begin
          out1_reg <= s_data;
        end
      end

      // The stage takes every word offered (the room was counted); the checker asserts it.
      wire [OUT_CNT_W:0] out_sum;
      assign out_sum = {1'b0, kept} + {{OUT_CNT_W{1'b0}}, out_s_valid} +
          {{OUT_CNT_W{1'b0}}, two_in};
      assign out_s_ready = (out_sum <= OUT_DEPTH[OUT_CNT_W:0]);
      /* verilator lint_off UNUSEDSIGNAL */
      // The room flag is for the bound checker only: the bypass and the reads count the room.
      wire unused_out_ready = out_s_ready;
      /* verilator lint_on UNUSEDSIGNAL */
      assign out_count = out_cnt_reg;
      assign m_valid   = (out_cnt_reg != {OUT_CNT_W{1'b0}});
      assign m_data    = out0_reg;
    end else begin : g_out
      // At most one word arrives per cycle: the bypass requires no read in flight.
      omr_sync_fifo #(
          .WIDTH(WIDTH),
          .DEPTH(OUT_DEPTH)
      ) u_out (
          .clk    (clk),
          .rst    (rst),
          .s_valid(out_s_valid),
          .s_ready(out_s_ready),
          .s_data (out_s_data),
          .m_valid(m_valid),
          .m_ready(m_ready),
          .m_data (m_data),
          .count  (out_count)
      );
    end
  endgenerate

  assign s_ready = ready_reg;
  assign count   = count_reg;

endmodule
