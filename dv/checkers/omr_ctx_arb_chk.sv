// omr_ctx_arb_chk: bound checker of omr_ctx_arb (arbitration stage of the context cache).
// The client grant is one-hot or zero and only to an eligible client; at most one of parked head,
// restart and client is granted, an internal grant only on its request; while a client is
// eligible an internal request is granted only after INT_AGE refused cycles, and then in that
// cycle; a client that stays eligible is granted within 7 cycles (at most five other clients
// and one internal grant before it, as INT_AGE is at least 6).
module omr_ctx_arb_chk #(
    parameter int INT_AGE = 15
) (
    input logic       clk,
    input logic       rst,
    input logic [5:0] elig,
    input logic [5:0] grant,
    input logic       g_rty,
    input logic       g_rs,
    input logic       g_cl,
    input logic       rty_req,
    input logic       rs_req,
    input logic       int_pend,
    input logic [3:0] int_age_reg
);

  localparam int FAIR_MAX = 6;

  initial begin
    if (INT_AGE < 6) $error("omr_ctx_arb_chk: the 7-cycle client bound needs INT_AGE >= 6");
  end

  int wait_cnt[6];

  always_ff @(posedge clk) begin
    for (int c = 0; c < 6; c++) begin
      if (rst || !elig[c] || grant[c]) begin
        wait_cnt[c] <= 0;
      end else begin
        wait_cnt[c] <= wait_cnt[c] + 1;
      end
    end
  end

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (rst) $onehot0(grant))
  else $error("omr_ctx_arb_chk: client grant not one-hot");

  a_grant_elig :
  assert property (@(posedge clk) disable iff (rst) (grant & ~elig) == 6'd0)
  else $error("omr_ctx_arb_chk: grant to a client that is not eligible");

  a_one_source :
  assert property (@(posedge clk) disable iff (rst) $onehot0({g_rty, g_rs, g_cl}))
  else $error("omr_ctx_arb_chk: two sources granted in one cycle");

  a_rty_req :
  assert property (@(posedge clk) disable iff (rst) g_rty |-> rty_req)
  else $error("omr_ctx_arb_chk: parked head granted without a request");

  a_rs_req :
  assert property (@(posedge clk) disable iff (rst) g_rs |-> rs_req)
  else $error("omr_ctx_arb_chk: restart granted without a request");

  a_int_aged :
  assert property (@(posedge clk) disable iff (rst)
      (g_rty || g_rs) && (elig != 6'd0) |-> int_age_reg == 4'(INT_AGE))
  else $error("omr_ctx_arb_chk: internal grant before its age bound while a client waits");

  a_int_bound :
  assert property (@(posedge clk) disable iff (rst)
      int_pend && (int_age_reg == 4'(INT_AGE)) |-> g_rty || g_rs)
  else $error("omr_ctx_arb_chk: internal request refused at its age bound");

  generate
    for (genvar c = 0; c < 6; c++) begin : g_fair
      a_fair :
      assert property (@(posedge clk) disable iff (rst) wait_cnt[c] <= FAIR_MAX)
      else
        $error(
            "omr_ctx_arb_chk: client %0d eligible for %0d cycles without a grant", c, wait_cnt[c]
        );
    end
  endgenerate

endmodule

bind omr_ctx_arb omr_ctx_arb_chk #(
    .INT_AGE(INT_AGE)
) u_omr_ctx_arb_chk (
    .clk        (clk),
    .rst        (rst),
    .elig       (elig),
    .grant      (grant),
    .g_rty      (g_rty),
    .g_rs       (g_rs),
    .g_cl       (g_cl),
    .rty_req    (rty_req),
    .rs_req     (rs_req),
    .int_pend   (int_pend),
    .int_age_reg(int_age_reg)
);
