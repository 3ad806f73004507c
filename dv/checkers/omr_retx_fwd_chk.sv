// omr_retx_fwd_chk: bound checker of omr_retx_fwd (forwarding table of retransmission).
// At most one entry holds a queue (one-hot match); admission has a hit or a free entry; the
// processing stage writes and retires only valid entries.
module omr_retx_fwd_chk #(
    parameter int FE_N = 16
) (
    input logic                    clk,
    input logic                    rst,
    input logic [        FE_N-1:0] match,
    input logic [        FE_N-1:0] valid_reg,
    input logic                    adm_inc,
    input logic                    lk_hit,
    input logic                    lk_free,
    input logic [$clog2(FE_N)-1:0] w_idx,
    input logic                    p_we,
    input logic                    p_dec
);

  a_match_onehot :
  assert property (@(posedge clk) disable iff (rst) $onehot0(match))
  else $error("omr_retx_fwd_chk: two entries hold one queue");

  a_adm_room :
  assert property (@(posedge clk) disable iff (rst) adm_inc |-> lk_hit || lk_free)
  else $error("omr_retx_fwd_chk: admission without a hit or a free entry");

  a_p_valid :
  assert property (@(posedge clk) disable iff (rst) (p_we || p_dec) |-> valid_reg[w_idx])
  else $error("omr_retx_fwd_chk: processing writes or retires a free entry");

endmodule

bind omr_retx_fwd omr_retx_fwd_chk #(
    .FE_N(FE_N)
) u_omr_retx_fwd_chk (
    .clk      (clk),
    .rst      (rst),
    .match    (match),
    .valid_reg(valid_reg),
    .adm_inc  (adm_inc),
    .lk_hit   (lk_hit),
    .lk_free  (lk_free),
    .w_idx    (w_idx),
    .p_we     (p_we),
    .p_dec    (p_dec)
);
