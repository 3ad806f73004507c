// omr_resp_srdc: directory of selective repeat's deferred completions (responder classify).
// Function: SLOTS slots, each held by one queue with deferred-completion records in the pool
//   (the tail's omr_dmq, one list per slot in MSN order): the queue and its end bitmap (bit i
//   set when EPSN + 1 + i is a Send end placed out of order whose record is in the list).
//   Classify looks a queue up in C0 (SLOTS comparators on flops) and writes a slot in C1
//   through one port: a new end bit, the bitmap shifted by an EPSN advance, or the slot freed
//   (its bitmap empty, or the queue's RQ flush). Beside the bitmap a slot holds the list
//   positions of its Write-with-immediate records (at most OMR_SRDC_WIM, ascending) and their
//   count as the last packet found them, and the k of that packet's release, which classify
//   applies to them in the next packet's C1. A free slot is chosen by a priority encoder over
//   the valid bits.
// Latency: lookup combinational; a write takes effect in the next cycle (classify bypasses
//   its C1 write to a C0 packet of the same queue).
// Handshakes: none; classify allocates only while free_any is set and only for a queue
//   without a slot (asserted by omr_resp_cls_chk).
`include "omr_defs.vh"
module omr_resp_srdc #(
    parameter integer QID_W = 15,
    parameter integer SLOTS = 16
) (
    input  wire                        clk,       // clock
    input  wire                        rst,       // synchronous reset, active high
    // lookup (C0)
    input  wire [           QID_W-1:0] lk_qid,    // queue
    output reg                         lk_hit,    // the queue holds a slot
    output reg  [   $clog2(SLOTS)-1:0] lk_idx,    // the slot
    output reg  [               127:0] lk_ebm,    // its end bitmap
    output reg  [`OMR_SRDC_WIM_CW-1:0] lk_wim_n,  // its Write-with-immediate records
    output reg  [`OMR_SRDC_WIM_LW-1:0] lk_wim,    // their list positions
    output reg  [                 7:0] lk_wim_k,  // release k not yet applied to them
    // free slot
    output wire                        free_any,  // a slot is free
    output reg  [   $clog2(SLOTS)-1:0] free_idx,  // the lowest free slot
    // write (C1)
    input  wire                        wr_en,     // write a slot
    input  wire                        wr_vld,    // 1: held (allocate or update), 0: free
    input  wire [   $clog2(SLOTS)-1:0] wr_idx,    // slot
    input  wire [           QID_W-1:0] wr_qid,    // queue that holds it
    input  wire [               127:0] wr_ebm,    // its end bitmap
    input  wire [`OMR_SRDC_WIM_CW-1:0] wr_wim_n,  // Write-with-immediate records held
    input  wire [`OMR_SRDC_WIM_LW-1:0] wr_wim,    // their list positions
    input  wire [                 7:0] wr_wim_k   // release k not yet applied to them
);

  localparam integer IW = $clog2(SLOTS);

  generate
    if (SLOTS < 2 || (SLOTS & (SLOTS - 1)) != 0) begin : g_bad_slots
      $error("omr_resp_srdc: SLOTS must be a power of two, at least 2");
    end
  endgenerate

  reg     [           SLOTS-1:0] vld_reg;
  reg     [           QID_W-1:0] qid_reg [SLOTS];
  reg     [               127:0] ebm_reg [SLOTS];
  reg     [`OMR_SRDC_WIM_CW-1:0] wimn_reg[SLOTS];
  reg     [`OMR_SRDC_WIM_LW-1:0] wim_reg [SLOTS];
  reg     [                 7:0] wimk_reg[SLOTS];
  integer                        i;
  integer                        j;

  always @(posedge clk) begin
    if (rst) begin
      vld_reg <= {SLOTS{1'b0}};
    end else if (wr_en) begin
      vld_reg[wr_idx] <= wr_vld;
    end
  end

  always @(posedge clk) begin
    if (wr_en && wr_vld) begin
      qid_reg[wr_idx]  <= wr_qid;
      ebm_reg[wr_idx]  <= wr_ebm;
      wimn_reg[wr_idx] <= wr_wim_n;
      wim_reg[wr_idx]  <= wr_wim;
      wimk_reg[wr_idx] <= wr_wim_k;
    end
  end

  // One slot per queue, so at most one slot matches.
  always @* begin
    lk_hit   = 1'b0;
    lk_idx   = {IW{1'b0}};
    lk_ebm   = 128'd0;
    lk_wim_n = {`OMR_SRDC_WIM_CW{1'b0}};
    lk_wim   = {`OMR_SRDC_WIM_LW{1'b0}};
    lk_wim_k = 8'd0;
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (vld_reg[i] && qid_reg[i] == lk_qid) begin
        lk_hit   = 1'b1;
        lk_idx   = i[IW-1:0];
        lk_ebm   = ebm_reg[i];
        lk_wim_n = wimn_reg[i];
        lk_wim   = wim_reg[i];
        lk_wim_k = wimk_reg[i];
      end
    end
  end

  always @* begin
    free_idx = {IW{1'b0}};
    for (j = SLOTS - 1; j >= 0; j = j - 1) begin
      if (!vld_reg[j]) begin
        free_idx = j[IW-1:0];
      end
    end
  end

  assign free_any = !(&vld_reg);

endmodule
