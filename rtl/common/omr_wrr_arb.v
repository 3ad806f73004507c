// omr_wrr_arb: weighted round-robin arbiter over N requesters.
// Function: as omr_rr_arb, but the granted requester keeps priority for up to its weight of
//   accepted grants while it keeps requesting; then priority moves past it. A weight of 0
//   counts as 1. If the holder stops requesting, the next requester in round-robin order wins
//   and starts its own count.
// Latency: grant and grant_idx are combinational from req and the registered pointer; the
//   pointer and the grant count change at the edge after an accept.
// Handshakes: grant one-hot or zero, only to a requester; accept only with a grant. weight is
//   sampled when a grant is accepted.
// Reset: rst points priority at requester 0 with a zero count.
module omr_wrr_arb #(
    parameter N        = 4,
    parameter WEIGHT_W = 4
) (
    input  wire                  clk,        // clock
    input  wire                  rst,        // synchronous reset, active high
    input  wire [         N-1:0] req,        // request per requester
    input  wire [N*WEIGHT_W-1:0] weight,     // weight of requester i at [i*WEIGHT_W +: WEIGHT_W]
    output wire [         N-1:0] grant,      // one-hot or zero grant
    output wire [ $clog2(N)-1:0] grant_idx,  // index of the granted requester
    input  wire                  accept      // the grant was used
);

  localparam IDX_W = $clog2(N);

  generate
    if (N < 2) begin : g_bad_n
      $error("omr_wrr_arb: N must be at least 2");
    end
    if (WEIGHT_W < 1) begin : g_bad_weight_w
      $error("omr_wrr_arb: WEIGHT_W must be at least 1");
    end
  endgenerate

  reg  [       N-1:0] mask_reg;
  reg  [       N-1:0] mask_next;
  reg  [   IDX_W-1:0] last_reg;
  reg  [   IDX_W-1:0] last_next;
  reg  [WEIGHT_W-1:0] cnt_reg;
  reg  [WEIGHT_W-1:0] cnt_next;
  reg  [   IDX_W-1:0] idx;
  reg  [WEIGHT_W-1:0] grant_weight;

  wire [       N-1:0] masked_req;
  wire [       N-1:0] masked_grant;
  wire [       N-1:0] plain_grant;
  wire [WEIGHT_W-1:0] eff_weight;
  wire [WEIGHT_W-1:0] run_cnt;
  wire                run_done;

  assign masked_req   = req & mask_reg;
  // x & -x isolates the lowest set bit.
  assign masked_grant = masked_req & (~masked_req + 1'b1);
  assign plain_grant  = req & (~req + 1'b1);
  assign grant        = (masked_req != {N{1'b0}}) ? masked_grant : plain_grant;

  // One-hot to index, and the granted requester's weight, by AND-OR over the one-hot grant.
  integer i;
  always @* begin
    idx          = {IDX_W{1'b0}};
    grant_weight = {WEIGHT_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (grant[i]) begin
        idx          = idx | i[IDX_W-1:0];
        grant_weight = grant_weight | weight[i*WEIGHT_W+:WEIGHT_W];
      end
    end
  end

  assign grant_idx = idx;
  assign eff_weight = (grant_weight == {WEIGHT_W{1'b0}}) ? {{(WEIGHT_W - 1) {1'b0}}, 1'b1} :
      grant_weight;
  // Accepted grants in the current run of this requester, counting this one. cnt_reg is below
  // the weight, so the increment cannot overflow.
  assign run_cnt = (idx == last_reg) ? cnt_reg + 1'b1 : {{(WEIGHT_W - 1) {1'b0}}, 1'b1};
  assign run_done = (run_cnt >= eff_weight);

  always @* begin
    mask_next = mask_reg;
    last_next = last_reg;
    cnt_next  = cnt_reg;
    if (accept && (grant != {N{1'b0}})) begin
      last_next = idx;
      if (run_done) begin
        // Requesters strictly above the grant.
        mask_next = ~(grant | (grant - 1'b1));
        cnt_next  = {WEIGHT_W{1'b0}};
      end else begin
        // The grant and the requesters above it.
        mask_next = ~(grant - 1'b1);
        cnt_next  = run_cnt;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      mask_reg <= {N{1'b1}};
      last_reg <= {IDX_W{1'b0}};
      cnt_reg  <= {WEIGHT_W{1'b0}};
    end else begin
      mask_reg <= mask_next;
      last_reg <= last_next;
      cnt_reg  <= cnt_next;
    end
  end

endmodule
