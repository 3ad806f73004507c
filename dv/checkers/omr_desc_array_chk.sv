// omr_desc_array_chk: bound checker of omr_desc_array (one descriptor cell array).
// No landing is taken while a landing is in P1 (a block may pass again), the source
// grant is one-hot, pending entries and refill commands are added only with room, a landing
// block is released only while it is offered, and the window invariants of the record hold
// after every request (start at the request, or one block before it when the request kept the
// previous block, and the fill end at most SLOTS blocks past the start); an invalidation
// leaves the record invalid when it names the cell's owner and does not write it otherwise.
module omr_desc_array_chk #(
    parameter int SLOTS = 8,
    parameter int PEND  = 16
) (
    input logic                      clk,
    input logic                      rst,
    input logic                      init_reg,
    input logic                      p0_go,
    input logic                      p1_v_reg,
    input logic                      land_p1,
    input logic                      rec_we,
    input logic [               4:0] src_gnt,
    input logic                      pend_add,
    input logic [$clog2(PEND+1)-1:0] pend_count,
    input logic                      refill,
    input logic                      cmd_room,
    input logic                      s_land_pop,
    input logic                      s_land_valid,
    input logic                      is_req,
    input logic                      hint_miss,
    input logic [              15:0] p1_idx,
    input logic [              15:0] rec_wr_start,
    input logic                      rec_wr_lag,
    input logic [              15:0] rec_wr_fend,
    input logic                      is_inv,
    input logic                      mine,
    input logic                      rec_wr_ov
);

  a_no_init_op :
  assert property (@(posedge clk) disable iff (rst) !(p0_go && init_reg))
  else $error("omr_desc_array_chk: operation taken during the reset sweep");

  a_land_spacing :
  assert property (@(posedge clk) disable iff (rst) !(p0_go && src_gnt[1] && land_p1))
  else $error("omr_desc_array_chk: landing taken while a landing is in P1");

  a_write_p1 :
  assert property (@(posedge clk) disable iff (rst) rec_we |-> p1_v_reg)
  else $error("omr_desc_array_chk: record write outside an operation");

  a_grant :
  assert property (@(posedge clk) disable iff (rst) p0_go |-> $onehot(src_gnt))
  else $error("omr_desc_array_chk: source grant not one-hot");

  a_pend_room :
  assert property (@(posedge clk) disable iff (rst) pend_add |-> 32'(pend_count) < PEND)
  else $error("omr_desc_array_chk: pending entry added while full");

  a_cmd_room :
  assert property (@(posedge clk) disable iff (rst) refill |-> cmd_room)
  else $error("omr_desc_array_chk: refill command without room");

  a_land_pop :
  assert property (@(posedge clk) disable iff (rst) s_land_pop |-> s_land_valid)
  else $error("omr_desc_array_chk: landing popped while none is offered");

  // A hint that misses is answered and leaves the cell alone.
  a_hint_miss :
  assert property (@(posedge clk) disable iff (rst) hint_miss |-> !rec_we && !pend_add && !refill)
  else $error("omr_desc_array_chk: a missed hint changed the cell");
  a_inval :
  assert property (@(posedge clk) disable iff (rst) is_inv |-> (rec_we == mine) && !(mine && rec_wr_ov))
  else $error("omr_desc_array_chk: invalidation did not leave the queue's record invalid");

  a_window :
  assert property (@(posedge clk) disable iff (rst)
      is_req |-> 16'(rec_wr_start + 16'(rec_wr_lag)) == p1_idx &&
          32'(16'(rec_wr_fend - rec_wr_start)) <= SLOTS)
  else
    $error(
        "omr_desc_array_chk: window start %0d fill end %0d after request %0d",
        rec_wr_start,
        rec_wr_fend,
        p1_idx
    );

endmodule

bind omr_desc_array omr_desc_array_chk #(
    .SLOTS(SLOTS),
    .PEND (PEND)
) u_omr_desc_array_chk (
    .clk         (clk),
    .rst         (rst),
    .init_reg    (init_reg),
    .p0_go       (p0_go),
    .p1_v_reg    (p1_v_reg),
    .land_p1     (land_p1),
    .rec_we      (rec_we),
    .src_gnt     (src_gnt),
    .pend_add    (pend_add),
    .pend_count  (pend_count),
    .refill      (refill),
    .cmd_room    (cmd_room),
    .s_land_pop  (s_land_pop),
    .s_land_valid(s_land_valid),
    // Requests that write the record: a request, or a hint that hit.
    .is_req      (is_rq || (is_hint && in_win)),
    .hint_miss   (is_hint && !in_win),
    .p1_idx      (p1_idx),
    .rec_wr_start(rec_wr[R_START+:16]),
    .rec_wr_lag  (rec_wr[R_LAG]),
    .rec_wr_fend (rec_wr[R_FEND+:16]),
    .is_inv      (is_inv),
    .mine        (mine),
    .rec_wr_ov   (rec_wr[R_OV])
);
