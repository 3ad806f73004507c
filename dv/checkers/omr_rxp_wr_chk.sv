// omr_rxp_wr_chk: bound checker of omr_rxp_wr (RX buffer writer).
// Reserved slots stay within INFO_DEPTH; a block is taken only when offered; at most one link
// write per cycle (a new block's link and a chain end never coincide); rows are written only
// for stored beats, always with their low half; a frame's first beat sees the previous chain
// end already scheduled.
module omr_rxp_wr_chk #(
    parameter int INFO_DEPTH = 16
) (
    input logic                            clk,
    input logic                            rst,
    input logic [$clog2(INFO_DEPTH+1)-1:0] resv_reg,
    input logic                            resv_release,
    input logic                            alloc_valid,
    input logic                            alloc_ready,
    input logic                            got_blk,
    input logic                            first_reg,
    input logic                            end_pend_reg,
    input logic                            store,
    input logic                            m_wr_valid,
    input logic [                     1:0] m_wr_mask
);

  a_resv_max :
  assert property (@(posedge clk) disable iff (rst) 32'(resv_reg) <= INFO_DEPTH)
  else $error("omr_rxp_wr_chk: %0d reserved slots above INFO_DEPTH", resv_reg);

  a_release :
  assert property (@(posedge clk) disable iff (rst) resv_release |-> resv_reg != '0)
  else $error("omr_rxp_wr_chk: slot released with none reserved");

  a_alloc_offer :
  assert property (@(posedge clk) disable iff (rst) got_blk |-> alloc_valid && alloc_ready)
  else $error("omr_rxp_wr_chk: block taken without an offer");

  a_one_link :
  assert property (@(posedge clk) disable iff (rst) !(got_blk && !first_reg && end_pend_reg))
  else $error("omr_rxp_wr_chk: two link writes in one cycle");

  a_row_store :
  assert property (@(posedge clk) disable iff (rst) m_wr_valid |-> store && m_wr_mask[0])
  else $error("omr_rxp_wr_chk: row write for a beat that is not stored, or without its low half");

endmodule

bind omr_rxp_wr omr_rxp_wr_chk #(
    .INFO_DEPTH(INFO_DEPTH)
) u_omr_rxp_wr_chk (
    .clk         (clk),
    .rst         (rst),
    .resv_reg    (resv_reg),
    .resv_release(resv_release),
    .alloc_valid (alloc_valid),
    .alloc_ready (alloc_ready),
    .got_blk     (got_blk),
    .first_reg   (first_reg),
    .end_pend_reg(end_pend_reg),
    .store       (store),
    .m_wr_valid  (m_wr_valid),
    .m_wr_mask   (m_wr_mask)
);
