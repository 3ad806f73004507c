// omr_rr_arb: round-robin arbiter over N requesters.
// Function: grants the first requester at or after the priority pointer, wrapping around. The
//   pointer is kept as a mask of the requesters above the last accepted grant.
// Latency: grant and grant_idx are combinational from req and the registered mask (one N-bit
//   add per level for the lowest-set-bit search, two levels). accept moves the pointer past
//   the granted requester at the next edge; without accept the grant and pointer stay.
// Handshakes: grant is one-hot or zero, and only to a requester. accept must only be high in
//   a cycle with a grant; it may depend on grant.
// Reset: rst points priority at requester 0.
module omr_rr_arb #(
    parameter N = 4
) (
    input  wire                 clk,        // clock
    input  wire                 rst,        // synchronous reset, active high
    input  wire [        N-1:0] req,        // request per requester
    output wire [        N-1:0] grant,      // one-hot or zero grant
    output wire [$clog2(N)-1:0] grant_idx,  // index of the granted requester
    input  wire                 accept      // the grant was used
);

  localparam IDX_W = $clog2(N);

  generate
    if (N < 2) begin : g_bad_n
      $error("omr_rr_arb: N must be at least 2");
    end
  endgenerate

  reg  [    N-1:0] mask_reg;
  reg  [    N-1:0] mask_next;
  reg  [IDX_W-1:0] idx;

  wire [    N-1:0] masked_req;
  wire [    N-1:0] masked_grant;
  wire [    N-1:0] plain_grant;

  assign masked_req   = req & mask_reg;
  // x & -x isolates the lowest set bit.
  assign masked_grant = masked_req & (~masked_req + 1'b1);
  assign plain_grant  = req & (~req + 1'b1);
  assign grant        = (masked_req != {N{1'b0}}) ? masked_grant : plain_grant;

  // One-hot to index: OR of the indices of the set bits.
  integer i;
  always @* begin
    idx = {IDX_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (grant[i]) begin
        idx = idx | i[IDX_W-1:0];
      end
    end
  end

  assign grant_idx = idx;

  // Requesters strictly above the accepted grant: ~(grant | (grant - 1)).
  always @* begin
    mask_next = mask_reg;
    if (accept && (grant != {N{1'b0}})) begin
      mask_next = ~(grant | (grant - 1'b1));
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      mask_reg <= {N{1'b1}};
    end else begin
      mask_reg <= mask_next;
    end
  end

endmodule
