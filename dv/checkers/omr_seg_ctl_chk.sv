// omr_seg_ctl_chk: bound checker of omr_seg_ctl (the segmenter's service control).
// One-hot selects (allocation, grants, ready-queue push, rewind attach), one READ in flight
// per slot, flush CQE pushes only into reserved space, rewinds attached to at most one slot;
// replay slots (selective repeat) only for one-packet rewinds, without write-back or report;
// a hint block request only with a dispatch, for the slot it allocates, and no other block
// request of a slot while its hint is unanswered.
module omr_seg_ctl_chk #(
    parameter int NSLOT = 8
) (
    input logic                     clk,
    input logic                     rst,
    input logic [        NSLOT-1:0] alloc,
    input logic [        NSLOT-1:0] busy,
    input logic [        NSLOT-1:0] ctx_grant,
    input logic [        NSLOT-1:0] dq_grant,
    input logic [        NSLOT-1:0] rdy_grant,
    input logic [        NSLOT-1:0] rpt_grant,
    input logic [        NSLOT-1:0] err_grant,
    input logic [        NSLOT-1:0] rw_att,
    input logic [        NSLOT-1:0] rw_match,
    input logic [        NSLOT-1:0] fc_push,
    input logic [              1:0] fcq_count,
    input logic [              1:0] fres_reg,
    input logic                     m_ctx_req_valid,
    input logic                     m_ctx_req_ready,
    input logic [              7:0] m_ctx_req_tag,
    input logic                     e_valid,
    input logic [$clog2(NSLOT)-1:0] e_slot,
    input logic                     s_dsp_valid,
    input logic                     s_dsp_ready,
    input logic                     s_rwd_valid,
    input logic                     s_rwd_one,
    input logic                     rp_alloc,
    input logic [        NSLOT-1:0] rp_match,
    input logic [        NSLOT-1:0] rp_end,
    input logic [        NSLOT-1:0] ctx_wr,
    input logic                     fast_dq,
    input logic [        NSLOT-1:0] dq_elig,
    input logic                     m_dreq_valid,
    input logic                     m_dreq_ready,
    input logic                     m_dreq_hint,
    input logic [              7:0] m_dreq_tag,
    input logic                     drsp_seen,
    input logic                     drsp_hint,
    input logic [$clog2(NSLOT)-1:0] drsp_slot
);

  localparam int FCQ_DEPTH = 2;

  bit rd_out[NSLOT];

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int i = 0; i < NSLOT; i++) rd_out[i] <= 1'b0;
    end else begin
      if (m_ctx_req_valid && m_ctx_req_ready && !m_ctx_req_tag[7]) begin
        rd_out[m_ctx_req_tag[$clog2(NSLOT)-1:0]] <= 1'b1;
      end
      if (e_valid) begin
        rd_out[e_slot] <= 1'b0;
      end
    end
  end

  // Replay slots (one-packet rewinds of selective repeat): allocated only for a one-packet
  // rewind and never together with a dispatch; such a slot asks for no write-back, report,
  // malformed-WQE error or flush CQE, takes no Go-Back-N rewind, and only it ends as a replay.
  bit rp_slot[NSLOT];

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int i = 0; i < NSLOT; i++) rp_slot[i] <= 1'b0;
    end else begin
      for (int i = 0; i < NSLOT; i++) begin
        if (alloc[i]) rp_slot[i] <= rp_alloc;
        else if (rp_end[i]) rp_slot[i] <= 1'b0;
      end
    end
  end

  a_rp_alloc :
  assert property (@(posedge clk) disable iff (rst)
      rp_alloc |-> s_rwd_valid && s_rwd_one && $onehot(
      alloc
  ) && !(s_dsp_valid && s_dsp_ready))
  else $error("omr_seg_ctl_chk: replay slot allocated without a one-packet rewind");

  a_rp_match_onehot :
  assert property (@(posedge clk) disable iff (rst) $onehot0(rp_match))
  else $error("omr_seg_ctl_chk: a replay matched in two slots");

  generate
    for (genvar g = 0; g < NSLOT; g++) begin : g_rp
      a_rp_quiet :
      assert property (@(posedge clk) disable iff (rst)
          rp_slot[g] |-> !rpt_grant[g] && !err_grant[g] && !fc_push[g] && !rw_att[g] &&
          !(ctx_grant[g] && ctx_wr[g]))
      else $error("omr_seg_ctl_chk: replay slot %0d wrote back, reported or took a rewind", g);

      a_rp_end :
      assert property (@(posedge clk) disable iff (rst) rp_end[g] |-> rp_slot[g])
      else $error("omr_seg_ctl_chk: slot %0d ended as a replay without being one", g);
    end
  endgenerate

  a_alloc_onehot :
  assert property (@(posedge clk) disable iff (rst) $onehot0(alloc) && (alloc & busy) == '0)
  else $error("omr_seg_ctl_chk: allocation not one-hot or of a busy slot");

  a_grants_onehot :
  assert property (@(posedge clk) disable iff (rst) $onehot0(
      ctx_grant
  ) && $onehot0(
      dq_grant
  ) && $onehot0(
      rdy_grant
  ) && $onehot0(
      rpt_grant
  ) && $onehot0(
      err_grant
  ) && $onehot0(
      fc_push
  ))
  else $error("omr_seg_ctl_chk: a grant is not one-hot");

  a_rwd_onehot :
  assert property (@(posedge clk) disable iff (rst) $onehot0(rw_match) && $onehot0(rw_att))
  else $error("omr_seg_ctl_chk: a queue matched in two slots");

  a_read_once :
  assert property (@(posedge clk) disable iff (rst)
      m_ctx_req_valid && m_ctx_req_ready && !m_ctx_req_tag[7] && m_ctx_req_tag != 8'hFF |->
      !rd_out[m_ctx_req_tag[$clog2(
      NSLOT
  )-1:0]])
  else $error("omr_seg_ctl_chk: second READ of a slot in flight (response space)");

  // Hint requests: one per dispatch, of the allocated slot, answered before the slot asks for
  // another block.
  localparam int SW = $clog2(NSLOT);
  bit hint_out[NSLOT];

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int i = 0; i < NSLOT; i++) hint_out[i] <= 1'b0;
    end else begin
      if (m_dreq_valid && m_dreq_ready && m_dreq_hint) hint_out[m_dreq_tag[3+:SW]] <= 1'b1;
      if (drsp_seen && drsp_hint) hint_out[drsp_slot] <= 1'b0;
    end
  end

  a_hint_dispatch :
  assert property (@(posedge clk) disable iff (rst)
      fast_dq |-> s_dsp_valid && s_dsp_ready && $onehot(
      alloc
  ) && dq_elig == '0)
  else $error("omr_seg_ctl_chk: hint request without a dispatch");

  a_hint_answer :
  assert property (@(posedge clk) disable iff (rst) drsp_seen && drsp_hint |-> hint_out[drsp_slot])
  else $error("omr_seg_ctl_chk: hint answer for slot %0d without a hint", drsp_slot);

  a_hint_alone :
  assert property (@(posedge clk) disable iff (rst)
      m_dreq_valid && m_dreq_ready |-> !hint_out[m_dreq_tag[3+:SW]])
  else
    $error("omr_seg_ctl_chk: block request of slot %0d while its hint is out", m_dreq_tag[3+:SW]);

  a_fcqe_space :
  assert property (@(posedge clk) disable iff (rst) 32'(fcq_count) + 32'(fres_reg) <= FCQ_DEPTH)
  else $error("omr_seg_ctl_chk: flush CQE reservations beyond the FIFO");

  a_fcqe_push :
  assert property (@(posedge clk) disable iff (rst) fc_push != '0 |-> 32'(fcq_count) < FCQ_DEPTH)
  else $error("omr_seg_ctl_chk: flush CQE pushed into a full FIFO");

endmodule

bind omr_seg_ctl omr_seg_ctl_chk #(
    .NSLOT(NSLOT)
) u_omr_seg_ctl_chk (
    .clk            (clk),
    .rst            (rst),
    .alloc          (alloc),
    .busy           (busy),
    .ctx_grant      (ctx_grant),
    .dq_grant       (dq_grant),
    .rdy_grant      (rdy_grant),
    .rpt_grant      (rpt_grant),
    .err_grant      (err_grant),
    .rw_att         (rw_att),
    .rw_match       (rw_match),
    .fc_push        (fc_push),
    .fcq_count      (fcq_count),
    .fres_reg       (fres_reg),
    .m_ctx_req_valid(m_ctx_req_valid),
    .m_ctx_req_ready(m_ctx_req_ready),
    .m_ctx_req_tag  (m_ctx_req_tag),
    .e_valid        (e_valid),
    .e_slot         (e_slot),
    .s_dsp_valid    (s_dsp_valid),
    .s_dsp_ready    (s_dsp_ready),
    .s_rwd_valid    (s_rwd_valid),
    .s_rwd_one      (s_rwd_one),
    .rp_alloc       (rp_alloc),
    .rp_match       (rp_match),
    .rp_end         (rp_end),
    .ctx_wr         (ctx_wr),
    .fast_dq        (fast_dq),
    .dq_elig        (dq_elig),
    .m_dreq_valid   (m_dreq_valid),
    .m_dreq_ready   (m_dreq_ready),
    .m_dreq_hint    (m_dreq_hint),
    .m_dreq_tag     (m_dreq_tag),
    .drsp_seen      (drsp_seen),
    .drsp_hint      (drsp_hint),
    .drsp_slot      (drsp_slot)
);
