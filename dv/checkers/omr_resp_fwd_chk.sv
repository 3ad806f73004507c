// omr_resp_fwd_chk: bound checker of omr_resp_fwd (responder forwarding table).
// At most one entry holds a queue (one-hot match); counts stay within FE_N; every packet
// retired at the tail, classified or applied by the engine belongs to a valid entry; a new
// entry is taken only when no entry holds the queue.
module omr_resp_fwd_chk #(
    parameter int FE_N = 32
) (
    input logic                      clk,
    input logic                      rst,
    input logic [          FE_N-1:0] match,
    input logic [          FE_N-1:0] valid_reg,
    input logic [          FE_N-1:0] sv_reg,
    input logic                      lk_hit,
    input logic                      lk_free,
    input logic                      adm_inc,
    input logic [  $clog2(FE_N)-1:0] c1_idx,
    input logic                      cls_we,
    input logic                      cls_init,
    input logic [  $clog2(FE_N)-1:0] eng_idx,
    input logic                      eng_we,
    input logic [  $clog2(FE_N)-1:0] tl_idx,
    input logic                      tl_dec,
    input logic [  $clog2(FE_N)-1:0] scr_idx,
    input logic                      scr_set_fail,
    input logic [$clog2(FE_N+1)-1:0] busy_count
);

  a_match_onehot :
  assert property (@(posedge clk) disable iff (rst) $onehot0(match))
  else $error("omr_resp_fwd_chk: two entries hold one queue");

  a_adm_room :
  assert property (@(posedge clk) disable iff (rst) adm_inc |-> lk_hit || lk_free)
  else $error("omr_resp_fwd_chk: admission without a hit or a free entry");

  a_busy :
  assert property (@(posedge clk) disable iff (rst) 32'(busy_count) <= FE_N)
  else $error("omr_resp_fwd_chk: more entries in use than exist");

  a_cls_valid :
  assert property (@(posedge clk) disable iff (rst) cls_we |-> valid_reg[c1_idx])
  else $error("omr_resp_fwd_chk: classify writes a free entry");

  a_cls_init :
  assert property (@(posedge clk) disable iff (rst) cls_we && cls_init |-> !sv_reg[c1_idx])
  else $error("omr_resp_fwd_chk: classify initialises an entry that already has state");

  a_eng_valid :
  assert property (@(posedge clk) disable iff (rst)
      eng_we |-> valid_reg[eng_idx] && sv_reg[eng_idx])
  else $error("omr_resp_fwd_chk: engine writes an entry without state");

  a_tl_valid :
  assert property (@(posedge clk) disable iff (rst) tl_dec |-> valid_reg[tl_idx])
  else $error("omr_resp_fwd_chk: tail retires a packet of a free entry");

  a_scr_valid :
  assert property (@(posedge clk) disable iff (rst) scr_set_fail |-> valid_reg[scr_idx])
  else $error("omr_resp_fwd_chk: scatter stage marks a free entry");

endmodule

bind omr_resp_fwd omr_resp_fwd_chk #(
    .FE_N(FE_N)
) u_omr_resp_fwd_chk (
    .clk         (clk),
    .rst         (rst),
    .match       (match),
    .valid_reg   (valid_reg),
    .sv_reg      (sv_reg),
    .lk_hit      (lk_hit),
    .lk_free     (lk_free),
    .adm_inc     (adm_inc),
    .c1_idx      (c1_idx),
    .cls_we      (cls_we),
    .cls_init    (cls_init),
    .eng_idx     (eng_idx),
    .eng_we      (eng_we),
    .tl_idx      (tl_idx),
    .tl_dec      (tl_dec),
    .scr_idx     (scr_idx),
    .scr_set_fail(scr_set_fail),
    .busy_count  (busy_count)
);
