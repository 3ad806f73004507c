// omr_rxp_free_chk: bound checker of omr_rxp_free (RX frame release).
// The queue grant is one-hot or zero and only to a non-empty queue; no source queue is written
// while full; a handle is taken only when the walker is free or finishing; one block freed
// per cycle at most (the free list's own checker catches a double free).
module omr_rxp_free_chk (
    input logic       clk,
    input logic       rst,
    input logic [3:0] s_valid,
    input logic [3:0] q_s_ready,
    input logic [3:0] q_valid,
    input logic [3:0] grant,
    input logic       take,
    input logic       active_reg,
    input logic       walk_end
);

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (rst) $onehot0(grant))
  else $error("omr_rxp_free_chk: queue grant not one-hot");

  a_grant_valid :
  assert property (@(posedge clk) disable iff (rst) (grant & ~q_valid) == '0)
  else $error("omr_rxp_free_chk: grant to an empty queue");

  a_q_room :
  assert property (@(posedge clk) disable iff (rst) (s_valid & ~q_s_ready) == '0)
  else $error("omr_rxp_free_chk: release queue written while full");

  a_take :
  assert property (@(posedge clk) disable iff (rst) take |-> !active_reg || walk_end)
  else $error("omr_rxp_free_chk: handle taken while a walk continues");

endmodule

bind omr_rxp_free omr_rxp_free_chk u_omr_rxp_free_chk (
    .clk       (clk),
    .rst       (rst),
    .s_valid   (s_valid),
    .q_s_ready (q_s_ready),
    .q_valid   (q_valid),
    .grant     (grant),
    .take      (take),
    .active_reg(active_reg),
    .walk_end  (walk_end)
);
