// omr_wrr_arb_chk: bound checker of omr_wrr_arb.
// Grant one-hot or zero and only to a requester, a grant whenever any requester asks,
// grant_idx matching grant, accept only with a grant, and a fairness bound: a requester that
// keeps requesting sees at most (N-1) * (2^WEIGHT_W - 1) accepted grants to others before its
// own, the largest weight every other requester can use once.
module omr_wrr_arb_chk #(
    parameter int N        = 4,
    parameter int WEIGHT_W = 4
) (
    input logic                 clk,
    input logic                 rst,
    input logic [        N-1:0] req,
    input logic [        N-1:0] grant,
    input logic [$clog2(N)-1:0] grant_idx,
    input logic                 accept
);

  localparam int unsigned MAX_WAIT = (N - 1) * ((1 << WEIGHT_W) - 1);

  int unsigned wait_cnt[N];

  always_ff @(posedge clk) begin
    for (int i = 0; i < N; i++) begin
      if (rst || !req[i] || (accept && grant[i])) begin
        wait_cnt[i] <= 0;
      end else if (accept && grant != '0) begin
        wait_cnt[i] <= wait_cnt[i] + 1;
      end
    end
  end

  a_onehot0 :
  assert property (@(posedge clk) disable iff (rst) $onehot0(grant))
  else $error("omr_wrr_arb_chk: grant not one-hot or zero");

  a_grant_req :
  assert property (@(posedge clk) disable iff (rst) (grant & ~req) == '0)
  else $error("omr_wrr_arb_chk: grant to a requester that does not request");

  a_work_conserving :
  assert property (@(posedge clk) disable iff (rst) req != '0 |-> grant != '0)
  else $error("omr_wrr_arb_chk: requests but no grant");

  a_idx :
  assert property (@(posedge clk) disable iff (rst) grant != '0 |-> grant[grant_idx])
  else $error("omr_wrr_arb_chk: grant_idx does not match grant");

  a_accept :
  assert property (@(posedge clk) disable iff (rst) accept |-> grant != '0)
  else $error("omr_wrr_arb_chk: accept without a grant");

  generate
    for (genvar i = 0; i < N; i++) begin : g_fair
      a_fair :
      assert property (@(posedge clk) disable iff (rst) wait_cnt[i] <= MAX_WAIT)
      else $error("omr_wrr_arb_chk: requester %0d starved", i);
    end
  endgenerate

endmodule

bind omr_wrr_arb omr_wrr_arb_chk #(
    .N       (N),
    .WEIGHT_W(WEIGHT_W)
) u_omr_wrr_arb_chk (
    .clk      (clk),
    .rst      (rst),
    .req      (req),
    .grant    (grant),
    .grant_idx(grant_idx),
    .accept   (accept)
);
