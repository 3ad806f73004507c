// omr_ram_1rw_chk: bound checker of omr_ram_1rw.
// Checks that every access addresses a word below DEPTH, and compares each read against a
// shadow copy of the lanes written so far (lanes never written are not compared). The RAM has
// no reset; the shadow starts empty at time zero. With HOLD = 0 rdata is compared only in the
// cycle after a read (it is undefined in the others).
module omr_ram_1rw_chk #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 256,
    parameter int LANES = 1,
    parameter int HOLD  = 1
) (
    input logic                     clk,
    input logic                     en,
    input logic                     we,
    input logic [        LANES-1:0] wmask,
    input logic [$clog2(DEPTH)-1:0] addr,
    input logic [        WIDTH-1:0] wdata,
    input logic [        WIDTH-1:0] rdata
);

  localparam int LANE_W = WIDTH / LANES;

  bit   [WIDTH-1:0] shadow     [DEPTH];
  bit   [LANES-1:0] known      [DEPTH];
  bit   [WIDTH-1:0] exp_rdata;
  bit   [LANES-1:0] exp_known;
  logic [WIDTH-1:0] known_bits;

  always_ff @(posedge clk) begin
    if (en && !we && 32'(addr) < DEPTH) begin
      exp_rdata <= shadow[addr];
      exp_known <= known[addr];
    end
    if (en && we && 32'(addr) < DEPTH) begin
      for (int l = 0; l < LANES; l++) begin
        if (wmask[l]) begin
          shadow[addr][l*LANE_W+:LANE_W] <= wdata[l*LANE_W+:LANE_W];
          known[addr][l]                 <= 1'b1;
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

  a_addr_range :
  assert property (@(posedge clk) disable iff (armed != 2'd3) en |-> 32'(addr) < DEPTH)
  else $error("omr_ram_1rw_chk: address %0d beyond DEPTH %0d", addr, DEPTH);

  bit fresh = 1'b0;
  always @(posedge clk) fresh <= en && !we;

  // rdata holds between reads (HOLD = 1), so the last read's expected word stays valid until the
  // next.
  a_rdata :
  assert property (@(posedge clk) disable iff (armed != 2'd3)
      (HOLD != 0 || fresh) |-> ((rdata ^ exp_rdata) & known_bits) == '0)
  else $error("omr_ram_1rw_chk: read data differs from the last written data");

endmodule

bind omr_ram_1rw omr_ram_1rw_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .LANES(LANES),
    .HOLD (HOLD)
) u_omr_ram_1rw_chk (
    .clk  (clk),
    .en   (en),
    .we   (we),
    .wmask(wmask),
    .addr (addr),
    .wdata(wdata),
    .rdata(rdata)
);
