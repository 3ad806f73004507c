// omr_resp_popc: population count of a W-bit vector (responder classify, C1).
// Function: n = the number of ones in v, as a balanced tree of adders: W / 2 one-bit sums,
//   then pairs of sums level by level, log2(W) levels, each adder as wide as its level's sums
//   (the zero upper bits of the low levels are constants).
// Latency: combinational.
// Handshakes: none.
module omr_resp_popc #(
    parameter integer W = 128
) (
    input  wire [          W-1:0] v,  // vector
    output wire [$clog2(W+1)-1:0] n   // ones in v
);

  localparam integer L = $clog2(W);
  localparam integer NW = $clog2(W + 1);

  generate
    if (W < 2 || (W & (W - 1)) != 0) begin : g_bad_w
      $error("omr_resp_popc: W must be a power of two, at least 2");
    end
  endgenerate

  genvar l;
  genvar i;
  generate
    for (l = 0; l <= L; l = l + 1) begin : g_lvl
      wire [NW*(W>>l)-1:0] s;
      if (l == 0) begin : g_leaf
        for (i = 0; i < W; i = i + 1) begin : g_bit
          assign s[NW*i+:NW] = {{(NW - 1) {1'b0}}, v[i]};
        end
      end else begin : g_sum
        for (i = 0; i < (W >> l); i = i + 1) begin : g_add
          assign s[NW*i+:NW] = g_lvl[l-1].s[2*NW*i+:NW] + g_lvl[l-1].s[2*NW*i+NW+:NW];
        end
      end
    end
  endgenerate

  assign n = g_lvl[L].s[NW-1:0];

endmodule
