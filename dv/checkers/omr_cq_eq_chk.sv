// omr_cq_eq_chk: bound checker of omr_cq_eq (async event ring).
// An entry is written only while the ring has room; the write request holds until taken; a
// dropped event leaves the overflow status set; one source taken per cycle.
module omr_cq_eq_chk (
    input logic        clk,
    input logic        rst,
    input logic        put,
    input logic        room,
    input logic        drop,
    input logic        eq_ovf,
    input logic        m_ew_valid,
    input logic        m_ew_ready,
    input logic [47:0] m_ew_addr,
    input logic        s_qe_ready,
    input logic        s_ov_ready,
    input logic        s_ce_ready
);

  a_room :
  assert property (@(posedge clk) disable iff (rst) put |-> room)
  else $error("omr_cq_eq_chk: event written into a full or disabled ring");

  a_ovf :
  assert property (@(posedge clk) disable iff (rst) drop |=> eq_ovf)
  else $error("omr_cq_eq_chk: dropped event without the overflow status");

  omr_stream_chk #(
      .W  ($bits(m_ew_addr)),
      .MSG("omr_cq_eq_chk: entry write dropped or changed before taken")
  ) a_ew_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_ew_valid),
      .ready(m_ew_ready),
      .data (m_ew_addr)
  );

  a_src_onehot :
  assert property (@(posedge clk) disable iff (rst) $onehot0({s_qe_ready, s_ov_ready, s_ce_ready}))
  else $error("omr_cq_eq_chk: two event sources taken in one cycle");

endmodule

bind omr_cq_eq omr_cq_eq_chk u_omr_cq_eq_chk (
    .clk       (clk),
    .rst       (rst),
    .put       (put),
    .room      (room),
    .drop      (drop),
    .eq_ovf    (eq_ovf),
    .m_ew_valid(m_ew_valid),
    .m_ew_ready(m_ew_ready),
    .m_ew_addr (m_ew_addr),
    .s_qe_ready(s_qe_ready),
    .s_ov_ready(s_ov_ready),
    .s_ce_ready(s_ce_ready)
);
