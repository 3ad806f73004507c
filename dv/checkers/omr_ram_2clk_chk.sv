// omr_ram_2clk_chk: bound checker of omr_ram_2clk.
// Checks addresses below DEPTH on both ports, read data against a shadow copy of the words
// written so far (written on wr_clk, sampled on rd_clk), and read data held in rd_clk cycles
// without a read. The caller orders every write before the reads of its address across the
// clocks, so a mismatch is a caller's ordering fault as well as a RAM fault. The RAM has no
// reset; the shadow starts empty at time zero.
module omr_ram_2clk_chk #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 16
) (
    input logic                     wr_clk,
    input logic                     wr_en,
    input logic [$clog2(DEPTH)-1:0] wr_addr,
    input logic [        WIDTH-1:0] wr_data,
    input logic                     rd_clk,
    input logic                     rd_en,
    input logic [$clog2(DEPTH)-1:0] rd_addr,
    input logic [        WIDTH-1:0] rd_data
);

  bit   [WIDTH-1:0] shadow     [DEPTH];
  bit               known      [DEPTH];
  bit   [WIDTH-1:0] exp_rdata;
  bit               exp_known;
  logic [WIDTH-1:0] prev_rdata;

  always_ff @(posedge wr_clk) begin
    if (wr_en && 32'(wr_addr) < DEPTH) begin
      shadow[wr_addr] <= wr_data;
      known[wr_addr]  <= 1'b1;
    end
  end

  always_ff @(posedge rd_clk) begin
    if (rd_en && 32'(rd_addr) < DEPTH) begin
      exp_rdata <= shadow[rd_addr];
      exp_known <= known[rd_addr];
    end
    prev_rdata <= rd_data;
  end

  // The users' control registers take their reset values at the first clock edges, so the
  // checks of each port start after two of its edges (a testbench-only initial value).
  bit [1:0] wr_armed = 2'd0;
  bit [1:0] rd_armed = 2'd0;
  always @(posedge wr_clk) if (wr_armed != 2'd3) wr_armed <= wr_armed + 2'd1;
  always @(posedge rd_clk) if (rd_armed != 2'd3) rd_armed <= rd_armed + 2'd1;

  a_wr_addr_range :
  assert property (@(posedge wr_clk) disable iff (wr_armed != 2'd3) wr_en |-> 32'(wr_addr) < DEPTH)
  else $error("omr_ram_2clk_chk: write address %0d beyond DEPTH %0d", wr_addr, DEPTH);

  a_rd_addr_range :
  assert property (@(posedge rd_clk) disable iff (rd_armed != 2'd3) rd_en |-> 32'(rd_addr) < DEPTH)
  else $error("omr_ram_2clk_chk: read address %0d beyond DEPTH %0d", rd_addr, DEPTH);

  a_rd_data :
  assert property (@(posedge rd_clk) disable iff (rd_armed != 2'd3) $past(
      rd_en
  ) && exp_known |-> rd_data == exp_rdata)
  else $error("omr_ram_2clk_chk: read data differs from the last written data");

  a_rd_hold :
  assert property (@(posedge rd_clk) disable iff (rd_armed != 2'd3) !$past(
      rd_en
  ) |-> rd_data == prev_rdata)
  else $error("omr_ram_2clk_chk: read data changed without a read");

endmodule

bind omr_ram_2clk omr_ram_2clk_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_omr_ram_2clk_chk (
    .wr_clk (wr_clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .wr_data(wr_data),
    .rd_clk (rd_clk),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .rd_data(rd_data)
);
