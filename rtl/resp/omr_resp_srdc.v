// omr_resp_srdc: deferred completions of selective repeat (responder classify stage).
// Function: ENTRIES records, at most one per queue, each of a WQE-consuming message end (Send
//   LAST or ONLY, Write with immediate LAST or ONLY) placed out of order and not yet passed by
//   EPSN: queue, PSN of the packet, Send or Write with immediate, immediate present, solicited,
//   immediate, CQE byte count. Classify looks a queue up in C0 (ENTRIES comparators on flops)
//   and allocates or frees a record in C1 through one write port; a free entry is chosen by
//   a priority encoder over the valid bits.
// Latency: lookup combinational; a write takes effect in the next cycle (classify bypasses
//   its C1 write to a C0 packet of the same queue).
// Handshakes: none; classify allocates only while free_any is set and only for a queue
//   without a record (asserted by omr_resp_cls_chk).
module omr_resp_srdc #(
    parameter integer QID_W   = 15,
    parameter integer ENTRIES = 8,
    parameter integer REC_W   = 91
) (
    input  wire                       clk,       // clock
    input  wire                       rst,       // synchronous reset, active high
    // lookup (C0)
    input  wire [          QID_W-1:0] lk_qid,    // queue
    output reg                        lk_hit,    // the queue has a record
    output reg  [$clog2(ENTRIES)-1:0] lk_idx,    // its entry
    output reg  [          REC_W-1:0] lk_rec,    // its fields
    // free entry
    output wire                       free_any,  // an entry is free
    output reg  [$clog2(ENTRIES)-1:0] free_idx,  // the lowest free entry
    // write (C1)
    input  wire                       wr_en,     // write an entry
    input  wire                       wr_set,    // 1: allocate, 0: free
    input  wire [$clog2(ENTRIES)-1:0] wr_idx,    // entry
    input  wire [          QID_W-1:0] wr_qid,    // queue of an allocation
    input  wire [          REC_W-1:0] wr_rec     // fields of an allocation
);

  localparam integer IW = $clog2(ENTRIES);

  generate
    if (ENTRIES < 2 || (ENTRIES & (ENTRIES - 1)) != 0) begin : g_bad_entries
      $error("omr_resp_srdc: ENTRIES must be a power of two, at least 2");
    end
  endgenerate

  reg     [ENTRIES-1:0] vld_reg;
  reg     [  QID_W-1:0] qid_reg [ENTRIES];
  reg     [  REC_W-1:0] rec_reg [ENTRIES];
  integer               i;
  integer               j;

  always @(posedge clk) begin
    if (rst) begin
      vld_reg <= {ENTRIES{1'b0}};
    end else if (wr_en) begin
      vld_reg[wr_idx] <= wr_set;
    end
  end

  always @(posedge clk) begin
    if (wr_en && wr_set) begin
      qid_reg[wr_idx] <= wr_qid;
      rec_reg[wr_idx] <= wr_rec;
    end
  end

  // One record per queue, so at most one entry matches.
  always @* begin
    lk_hit = 1'b0;
    lk_idx = {IW{1'b0}};
    lk_rec = {REC_W{1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (vld_reg[i] && qid_reg[i] == lk_qid) begin
        lk_hit = 1'b1;
        lk_idx = i[IW-1:0];
        lk_rec = rec_reg[i];
      end
    end
  end

  always @* begin
    free_idx = {IW{1'b0}};
    for (j = ENTRIES - 1; j >= 0; j = j - 1) begin
      if (!vld_reg[j]) begin
        free_idx = j[IW-1:0];
      end
    end
  end

  assign free_any = !(&vld_reg);

endmodule
