// omr_ram_fifo: synchronous FIFO with its storage in an omr_ram_1r1w.
// Function: the ports of omr_sync_fifo. Entries wait in the RAM; a two-entry output FIFO of
//   flops (omr_sync_fifo) holds the prefetched head so that m_valid and m_data are registered.
//   While the RAM is empty and no read is in flight, a written word bypasses the RAM into the
//   output FIFO.
// Latency: one cycle from s_ to m_ on the bypass path, three cycles through the RAM (write,
//   read, output register). One push and one pop per cycle are sustained on both paths.
// Handshakes: s_valid/s_ready in, m_valid/m_ready out; s_ready, m_valid, m_data and count are
//   registers. A RAM read is issued only when the output FIFO will have room for its data in
//   the next cycle, counting the read in flight and this cycle's pop, so the output FIFO never
//   refuses a word. This makes the RAM read enable depend on m_ready in the same cycle.
// Reset: rst empties the FIFO; RAM contents are not reset and never read before written.
// RAM_HOLD: the RAM's HOLD parameter. The RAM's data is taken only in the cycle after its read,
//   so 0 (no hold register in the macro tiling) is always safe; 1, the default, keeps it.
module omr_ram_fifo #(
    parameter WIDTH    = 32,
    parameter DEPTH    = 64,
    parameter RAM_HOLD = 1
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

  // Output FIFO occupancy in the next cycle before this cycle's RAM read lands:
  // held entries plus the word arriving now, minus the pop.
  assign out_next_occ = {2'b00, out_count} + {{(OUT_CNT_W + 1) {1'b0}}, rd_inflight_reg} -
      {{(OUT_CNT_W + 1) {1'b0}}, pop};

  // The bypass keeps order: it is used only when nothing older is in the RAM or in flight.
  assign bypass = push && ram_empty && !rd_inflight_reg && out_s_ready;
  assign ram_write = push && !bypass;
  assign ram_read = !ram_empty && (out_next_occ < OUT_DEPTH);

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
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .LANES(1),
      .HOLD (RAM_HOLD)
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

  // At most one word arrives per cycle: the bypass requires no read in flight.
  assign out_s_valid = bypass || rd_inflight_reg;
  assign out_s_data  = rd_inflight_reg ? ram_rdata : s_data;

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

  assign s_ready = ready_reg;
  assign count   = count_reg;

endmodule
