// omr_ram_1r1w_chk: bound checker of omr_ram_1r1w.
// Checks known enables, addresses below DEPTH, and compares the read data, in the cycle after
// each read and in every cycle it is held, against a shadow copy of the lanes written so far,
// with the old word returned when the read and the write of one address fall in the same
// cycle. Covers that same-cycle case. The RAM has no reset; the shadow starts empty at time
// zero. With HOLD = 0 rd_data is compared only in the cycle after a read (it is undefined in
// the others).
module omr_ram_1r1w_chk #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 64,
    parameter int LANES = 1,
    parameter int HOLD  = 1
) (
    input logic                     clk,
    input logic                     wr_en,
    input logic [        LANES-1:0] wr_mask,
    input logic [$clog2(DEPTH)-1:0] wr_addr,
    input logic [        WIDTH-1:0] wr_data,
    input logic                     rd_en,
    input logic [$clog2(DEPTH)-1:0] rd_addr,
    input logic [        WIDTH-1:0] rd_data
);

  localparam int LANE_W = WIDTH / LANES;

  bit   [WIDTH-1:0] shadow     [DEPTH];
  bit   [LANES-1:0] known      [DEPTH];
  bit   [WIDTH-1:0] exp_rdata;
  bit   [LANES-1:0] exp_known;
  logic [WIDTH-1:0] known_bits;

  // Non-blocking updates: the read samples the shadow before this cycle's write.
  always_ff @(posedge clk) begin
    if (rd_en && 32'(rd_addr) < DEPTH) begin
      exp_rdata <= shadow[rd_addr];
      exp_known <= known[rd_addr];
    end
    if (wr_en && 32'(wr_addr) < DEPTH) begin
      for (int l = 0; l < LANES; l++) begin
        if (wr_mask[l]) begin
          shadow[wr_addr][l*LANE_W+:LANE_W] <= wr_data[l*LANE_W+:LANE_W];
          known[wr_addr][l]                 <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      known_bits[l*LANE_W+:LANE_W] = {LANE_W{exp_known[l]}};
    end
  end

  // The wrapper has no reset: its users' control registers take their reset values at the
  // first clock edges, so the checks start after two edges (a testbench-only initial value).
  bit [1:0] armed = 2'd0;
  always @(posedge clk) if (armed != 2'd3) armed <= armed + 2'd1;

  a_wr_addr_range :
  assert property (@(posedge clk) disable iff (armed != 2'd3) wr_en |-> 32'(wr_addr) < DEPTH)
  else $error("omr_ram_1r1w_chk: write address %0d beyond DEPTH %0d", wr_addr, DEPTH);

  a_rd_addr_range :
  assert property (@(posedge clk) disable iff (armed != 2'd3) rd_en |-> 32'(rd_addr) < DEPTH)
  else $error("omr_ram_1r1w_chk: read address %0d beyond DEPTH %0d", rd_addr, DEPTH);

  a_known_en :
  assert property (@(posedge clk) disable iff (armed != 2'd3) !$isunknown({wr_en, rd_en}))
  else $error("omr_ram_1r1w_chk: unknown read or write enable");

  c_rd_wr_same :
  cover property (@(posedge clk) disable iff (armed != 2'd3)
      rd_en && wr_en && wr_mask != '0 && rd_addr == wr_addr);

  bit fresh = 1'b0;
  always @(posedge clk) fresh <= rd_en;

  a_rd_data :
  assert property (@(posedge clk) disable iff (armed != 2'd3)
      (HOLD != 0 || fresh) |-> ((rd_data ^ exp_rdata) & known_bits) == '0)
  else $error("omr_ram_1r1w_chk: read data differs from the last written data");

endmodule

bind omr_ram_1r1w omr_ram_1r1w_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .LANES(LANES),
    .HOLD (HOLD)
) u_omr_ram_1r1w_chk (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_mask(wr_mask),
    .wr_addr(wr_addr),
    .wr_data(wr_data),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .rd_data(rd_data)
);
