// omr_resp_eng_chk: bound checker of omr_resp_eng (responder placement engine).
// A block of the walk (tag bit 7 clear) arrives only while one is awaited (a packet's WQE
// block, or the control block of a released Write-with-immediate record); request-info and
// tail entries are pushed only with room; a piece from a decoded control block is loaded only
// in the state that places them, for an SGE the WQE has. The request registers and credits
// are checked by omr_resp_eng_req_chk, the prefetch and set-aside by omr_resp_eng_pf_chk.
module omr_resp_eng_chk (
    input logic       clk,
    input logic       rst,
    input logic       s_rrsp_valid,
    input logic [7:0] s_rrsp_tag,
    input logic [3:0] st_reg,
    input logic       m_ri_push,
    input logic       m_ri_ready,
    input logic       m_tl_push,
    input logic       m_tl_ready,
    input logic       rpl_from_fast,
    input logic       fk_reg,
    input logic [4:0] r_nsge,
    input logic       h_has_rec,
    input logic       pk_valid,
    input logic       pk_pop,
    input logic       crd_ok,
    input logic       rpl_slot
);

  localparam logic [3:0] E_BLK = 4'd1;
  localparam logic [3:0] E_DCW = 4'd13;
  localparam logic [3:0] E_FAST = 4'd14;

  a_block_due :
  assert property (@(posedge clk) disable iff (rst)
      s_rrsp_valid && !s_rrsp_tag[7] |-> st_reg == E_BLK || st_reg == E_DCW)
  else $error("omr_resp_eng_chk: RQ block of the walk returned while none is awaited");

  a_ri_room :
  assert property (@(posedge clk) disable iff (rst) m_ri_push |-> m_ri_ready)
  else $error("omr_resp_eng_chk: request info pushed without room");

  a_tl_room :
  assert property (@(posedge clk) disable iff (rst) m_tl_push |-> m_tl_ready)
  else $error("omr_resp_eng_chk: tail entry pushed without room");

  a_fast_piece :
  assert property (@(posedge clk) disable iff (rst)
      rpl_from_fast |-> st_reg == E_FAST && h_has_rec && 5'(fk_reg) < r_nsge)
  else $error("omr_resp_eng_chk: decoded-block piece outside its state or beyond the WQE's SGEs");

  // Engine cycle tallies, printed every 16,384 cycles with packets taken (for the reports, not
  // checks): packets taken, cycles idle (no packet), waiting for a walk block, and in the
  // placement states waiting for placement credits, the rpl register, request-info or tail
  // FIFO room.
  longint unsigned e_cyc, e_pop, e_idle, e_blk, e_crd, e_rpl, e_ri, e_tl;
  always_ff @(posedge clk) begin
    if (rst) begin
      e_cyc  <= 0;
      e_pop  <= 0;
      e_idle <= 0;
      e_blk  <= 0;
      e_crd  <= 0;
      e_rpl  <= 0;
      e_ri   <= 0;
      e_tl   <= 0;
    end else begin
      e_cyc <= e_cyc + 1;
      if (pk_pop) e_pop <= e_pop + 1;
      if (st_reg == 4'd0 && !pk_valid) e_idle <= e_idle + 1;
      if (st_reg == E_BLK) e_blk <= e_blk + 1;
      if (pk_valid && !pk_pop && st_reg != E_BLK) begin
        if (!crd_ok) e_crd <= e_crd + 1;
        else if (!rpl_slot) e_rpl <= e_rpl + 1;
        else if (!m_ri_ready) e_ri <= e_ri + 1;
        else if (!m_tl_ready) e_tl <= e_tl + 1;
      end
      if (e_cyc[13:0] == 14'h3fff && e_pop != 0) begin
        $display(
            "omr_resp_eng_chk %m: cycle %0d: taken %0d, idle %0d, walk block %0d, waits: credits %0d rpl %0d ri %0d tl %0d",
            e_cyc, e_pop, e_idle, e_blk, e_crd, e_rpl, e_ri, e_tl);
        e_pop  <= 0;
        e_idle <= 0;
        e_blk  <= 0;
        e_crd  <= 0;
        e_rpl  <= 0;
        e_ri   <= 0;
        e_tl   <= 0;
      end
    end
  end

endmodule

bind omr_resp_eng omr_resp_eng_chk u_omr_resp_eng_chk (
    .clk          (clk),
    .rst          (rst),
    .s_rrsp_valid (s_rrsp_valid),
    .s_rrsp_tag   (s_rrsp_tag),
    .st_reg       (st_reg),
    .m_ri_push    (m_ri_push),
    .m_ri_ready   (m_ri_ready),
    .m_tl_push    (m_tl_push),
    .m_tl_ready   (m_tl_ready),
    .rpl_from_fast(rpl_from_fast),
    .fk_reg       (fk_reg),
    .r_nsge       (r_nsge),
    .h_has_rec    (h_has_rec),
    .pk_valid     (pk_valid),
    .pk_pop       (pk_pop),
    .crd_ok       (crd_ok),
    .rpl_slot     (rpl_slot)
);
