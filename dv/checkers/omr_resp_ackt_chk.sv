// omr_resp_ackt_chk: bound checker of omr_resp_ackt (ACK coalescing timer).
// The tail offers only what is taken; at most one held entry per queue; the output holds
// until taken; a held entry leaves within cfg_ack_timer + 4 cycles of its first held ACK,
// not counting cycles in which the output queue is full; per queue, the PSN of each ACK
// (syndrome ACK) leaving is not before the previous ACK's (24-bit serial order), so a held
// ACK never overtakes a newer one.
`include "omr_defs.vh"

module omr_resp_ackt_chk #(
    parameter int QID_W  = 15,
    parameter int HOLD_N = 8
) (
    input logic                    clk,
    input logic                    rst,
    input logic                    s_valid,
    input logic                    s_ready,
    input logic [      HOLD_N-1:0] vld_reg,
    input logic [      HOLD_N-1:0] alloc,
    input logic                    o_ready,
    input logic [            15:0] cfg_ack_timer,
    input logic                    m_valid,
    input logic                    m_ready,
    input logic [   `OMR_HD_W-1:0] m_desc,
    input logic [QID_W*HOLD_N-1:0] qid_flat
);

  a_offer_taken :
  assert property (@(posedge clk) disable iff (rst) s_valid |-> s_ready)
  else $error("omr_resp_ackt_chk: descriptor offered while not ready");

  omr_stream_chk #(
      .W  ($bits(m_desc)),
      .MSG("omr_resp_ackt_chk: output dropped or changed before ready")
  ) a_out_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_valid),
      .ready(m_ready),
      .data (m_desc)
  );

  // One entry per queue.
  always_ff @(posedge clk) begin
    if (!rst) begin
      for (int a = 0; a < HOLD_N; a++)
      for (int b = a + 1; b < HOLD_N; b++)
      if (vld_reg[a] && vld_reg[b] && qid_flat[a*QID_W+:QID_W] == qid_flat[b*QID_W+:QID_W])
        $error("omr_resp_ackt_chk: entries %0d and %0d hold the same queue", a, b);
    end
  end

  // Age of each entry, less the cycles in which the output queue had no room.
  int unsigned age[HOLD_N];

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int e = 0; e < HOLD_N; e++) age[e] <= 0;
    end else begin
      for (int e = 0; e < HOLD_N; e++) begin
        if (alloc[e]) age[e] <= 0;
        else if (vld_reg[e] && o_ready) age[e] <= age[e] + 1;
        if (vld_reg[e] && age[e] > int'(cfg_ack_timer) + 4)
          $error(
              "omr_resp_ackt_chk: held ACK of entry %0d waited %0d cycles, timer %0d",
              e,
              age[e],
              cfg_ack_timer
          );
      end
    end
  end

  // Per-queue order of the PSNs leaving.
  bit          [23:0] last_psn[int unsigned];
  bit          [23:0] psn;
  int unsigned        qid;

  assign psn = {
    m_desc[8*`OMR_TH_PSN+:8], m_desc[8*(`OMR_TH_PSN+1)+:8], m_desc[8*(`OMR_TH_PSN+2)+:8]
  };
  assign qid = int'(m_desc[`OMR_HD_QID+:QID_W]);

  always_ff @(posedge clk) begin
    if (!rst && m_valid && m_ready && m_desc[8*`OMR_TH_SYNDROME+:8] == `OMR_SYN_ACK) begin
      if (last_psn.exists(qid) && (24'(psn - last_psn[qid]) >= 24'h80_0000))
        $error("omr_resp_ackt_chk: queue %0d ACK PSN 0x%06h after 0x%06h", qid, psn, last_psn[qid]);
      last_psn[qid] = psn;
    end
  end

endmodule

bind omr_resp_ackt omr_resp_ackt_chk #(
    .QID_W (QID_W),
    .HOLD_N(HOLD_N)
) u_omr_resp_ackt_chk (
    .clk          (clk),
    .rst          (rst),
    .s_valid      (s_valid),
    .s_ready      (s_ready),
    .vld_reg      (vld_reg),
    .alloc        (alloc),
    .o_ready      (o_ready),
    .cfg_ack_timer(cfg_ack_timer),
    .m_valid      (m_valid),
    .m_ready      (m_ready),
    .m_desc       (m_desc),
    .qid_flat     (qid_flat)
);
