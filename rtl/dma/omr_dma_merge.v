// omr_dma_merge: merges rotated beats into packed output beats, one accumulator per stream.
// Function: for a beat of stream s, lanes below s_fill come from the stream's accumulator and
//   the others from s_data (or zero with s_zero). With s_emit the merged beat is output and the
//   accumulator takes the rotated beat, whose low lanes hold the bytes that overflowed into the
//   next output beat; without s_emit the merged beat stays in the accumulator. With s_flush the
//   accumulator itself is output (the overflow of a stream's final input beat). Output lanes
//   outside [s_lo, s_hi) are zero and their m_keep bits are clear.
// Latency: combinational from s_ to m_ (the caller registers m_ into its output FIFO); the
//   accumulators update at the clock edge.
// Handshakes: s_valid in, m_valid out (no ready: the caller reserved output space).
// Reset: none needed: accumulator lanes are read only below a fill level that a beat of the
//   same stream wrote, and valid is the caller's.
`include "omr_defs.vh"

module omr_dma_merge #(
    parameter DATA_W = 512,
    parameter NS     = 5
) (
    input wire clk,  // clock
    // input beat (rotated)
    input wire s_valid,  // beat present
    input wire [((NS > 1) ? $clog2(NS) : 1)-1:0] s_stream,  // stream of the beat
    input wire [DATA_W-1:0] s_data,  // rotated data
    input wire s_zero,  // use zero bytes instead of s_data
    input wire [$clog2(DATA_W/8)-1:0] s_fill,  // lanes below come from the accumulator
    input wire [$clog2(DATA_W/8)-1:0] s_lo,  // first output lane kept
    input wire [$clog2(DATA_W/8):0] s_hi,  // output lanes kept are below this
    input wire s_emit,  // output a beat
    input wire s_flush,  // output the accumulator
    // output beat
    output wire m_valid,  // output beat present
    output wire [((NS > 1) ? $clog2(NS) : 1)-1:0] m_stream,  // stream of the output beat
    output wire [DATA_W-1:0] m_data,  // output data, zero outside m_keep
    output wire [DATA_W/8-1:0] m_keep  // output lanes kept
);

  localparam KEEP_W = DATA_W / 8;
  localparam LANE_W = $clog2(KEEP_W);
  localparam SW = (NS > 1) ? $clog2(NS) : 1;

  generate
    if (NS < 1) begin : g_bad_ns
      $error("omr_dma_merge: NS must be at least 1");
    end
    if (KEEP_W < 16 || (KEEP_W & (KEEP_W - 1)) != 0) begin : g_bad_data_w
      $error("omr_dma_merge: DATA_W must be a power of two of at least 128");
    end
  endgenerate

  reg     [DATA_W-1:0] acc_reg   [0:NS-1];
  reg     [DATA_W-1:0] acc_sel;
  wire    [DATA_W-1:0] din;
  wire    [DATA_W-1:0] merged;
  wire    [DATA_W-1:0] outd;
  wire    [KEEP_W-1:0] fill_mask;
  wire    [KEEP_W-1:0] keep;

  integer              s;
  always @* begin
    acc_sel = acc_reg[0];
    for (s = 1; s < NS; s = s + 1) begin
      if (s_stream == s[SW-1:0]) begin
        acc_sel = acc_reg[s];
      end
    end
  end

  assign din = s_zero ? {DATA_W{1'b0}} : s_data;

  // Thermometer masks: lanes below s_fill, lanes at or above s_lo, lanes below s_hi.
  assign fill_mask = ~({KEEP_W{1'b1}} << s_fill);
  assign keep = ({KEEP_W{1'b1}} << s_lo) &
      (s_hi[LANE_W] ? {KEEP_W{1'b1}} : ~({KEEP_W{1'b1}} << s_hi[LANE_W-1:0]));

  genvar i;
  generate
    for (i = 0; i < KEEP_W; i = i + 1) begin : g_lane
      assign merged[8*i+:8] = fill_mask[i] ? acc_sel[8*i+:8] : din[8*i+:8];
      assign outd[8*i+:8]   = (s_flush ? acc_sel[8*i+:8] : merged[8*i+:8]) & {8{keep[i]}};
    end
  endgenerate

  // The accumulator of the beat's stream: after an output beat it keeps the rotated beat (its
  // low lanes are the overflow), otherwise the merged partial beat.
  genvar a;
  generate
    for (a = 0; a < NS; a = a + 1) begin : g_acc
      localparam [SW-1:0] STREAM = a;
      always @(posedge clk) begin
        if (s_valid && !s_flush && (s_stream == STREAM)) begin
          acc_reg[a] <= s_emit ? din : merged;
        end
      end
    end
  endgenerate

  assign m_valid  = s_valid && (s_emit || s_flush);
  assign m_stream = s_stream;
  assign m_data   = outd;
  assign m_keep   = keep;

endmodule
