// omr_dma_rot: pipelined byte rotator of a data beat, a log shifter in two register stages.
// Function: m_data lane l = s_data lane (l + s_rot) mod KEEP_W (rotate right by s_rot bytes,
//   towards lane 0). Stage A applies the high half of the rotate amount's bits, stage B the
//   low half; each stage is at most three 2:1 multiplexer levels at 512 bits. s_side travels
//   alongside unchanged.
// Latency: two cycles, one beat per cycle, no stall (the caller reserved downstream space).
// Handshakes: s_valid in, m_valid out (no ready). s_ inputs should come from registers or from
//   a RAM output, since stage A is combinational on them.
// Reset: rst clears the valid bits; data and side registers are not reset.
`include "omr_defs.vh"

module omr_dma_rot #(
    parameter DATA_W = 512,
    parameter SIDE_W = 8
) (
    input  wire                        clk,      // clock
    input  wire                        rst,      // synchronous reset, active high
    // input beat
    input  wire                        s_valid,  // beat present
    input  wire [          DATA_W-1:0] s_data,   // beat data
    input  wire [$clog2(DATA_W/8)-1:0] s_rot,    // rotate amount in bytes
    input  wire [          SIDE_W-1:0] s_side,   // side data
    // output beat
    output wire                        m_valid,  // rotated beat present
    output wire [          DATA_W-1:0] m_data,   // rotated data
    output wire [          SIDE_W-1:0] m_side    // side data of the beat
);

  localparam KEEP_W = DATA_W / 8;
  localparam LANE_W = $clog2(KEEP_W);
  localparam LO_W = LANE_W / 2;

  generate
    if (KEEP_W < 16 || (KEEP_W & (KEEP_W - 1)) != 0) begin : g_bad_data_w
      $error("omr_dma_rot: DATA_W must be a power of two of at least 128");
    end
    if (SIDE_W < 1) begin : g_bad_side_w
      $error("omr_dma_rot: SIDE_W must be at least 1");
    end
  endgenerate

  reg               a_valid_reg;
  reg  [DATA_W-1:0] a_data_reg;
  reg  [  LO_W-1:0] a_rot_reg;
  reg  [SIDE_W-1:0] a_side_reg;
  reg               b_valid_reg;
  reg  [DATA_W-1:0] b_data_reg;
  reg  [SIDE_W-1:0] b_side_reg;

  wire [DATA_W-1:0] a_stage     [0:LANE_W-LO_W];
  wire [DATA_W-1:0] b_stage     [       0:LO_W];

  // Stage A: rotate amount bits LO_W .. LANE_W-1.
  assign a_stage[0] = s_data;
  genvar k;
  generate
    for (k = LO_W; k < LANE_W; k = k + 1) begin : g_a
      localparam SH = 8 * (1 << k);
      assign a_stage[k-LO_W+1] = s_rot[k] ?
          {a_stage[k-LO_W][SH-1:0], a_stage[k-LO_W][DATA_W-1:SH]} : a_stage[k-LO_W];
    end
    // Stage B: rotate amount bits 0 .. LO_W-1.
    assign b_stage[0] = a_data_reg;
    for (k = 0; k < LO_W; k = k + 1) begin : g_b
      localparam SH = 8 * (1 << k);
      assign b_stage[k+1] = a_rot_reg[k] ? {b_stage[k][SH-1:0], b_stage[k][DATA_W-1:SH]} :
          b_stage[k];
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      a_valid_reg <= 1'b0;
      b_valid_reg <= 1'b0;
    end else begin
      a_valid_reg <= s_valid;
      b_valid_reg <= a_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      a_data_reg <= a_stage[LANE_W-LO_W];
      a_rot_reg  <= s_rot[LO_W-1:0];
      a_side_reg <= s_side;
    end
  end

  always @(posedge clk) begin
    if (a_valid_reg) begin
      b_data_reg <= b_stage[LO_W];
      b_side_reg <= a_side_reg;
    end
  end

  assign m_valid = b_valid_reg;
  assign m_data  = b_data_reg;
  assign m_side  = b_side_reg;

endmodule
