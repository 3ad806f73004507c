// omr_rxp_dq_chk: bound checker of omr_rxp_dq (RX dispatch queues and class credits).
// A take only with both credits available; a push only into a queue with room and only with
// a take of its class in the same cycle; per class the descriptor credits taken equal the
// queue's entries; a class queue's valid holds until taken; a release names a handle recorded since
// its last release, and the handle table returns what was recorded for it.
`include "omr_defs.vh"

module omr_rxp_dq_chk #(
    parameter int RXH_W = 8,
    parameter int REQ_Q = 16,
    parameter int ACK_Q = 16,
    parameter int RAW_Q = 4,
    // descriptor credit width, as omr_rxp_dq derives it
    parameter int DCR_W = 8
) (
    input logic                  clk,
    input logic                  rst,
    input logic                  q_ok,
    input logic                  take,
    input logic [           2:0] cls_take,
    input logic                  s_push_valid,
    input logic [           1:0] s_push_cls,
    input logic [           2:0] q_s_ready,
    input logic [   3*DCR_W-1:0] d_avail,
    input logic [     DCR_W-1:0] req_count,
    input logic [     DCR_W-1:0] ack_count,
    input logic [     DCR_W-1:0] raw_count,
    input logic                  s_rec_valid,
    input logic [     RXH_W-1:0] s_rec_handle,
    input logic                  s_rec_acct,
    input logic [           1:0] s_rec_cls,
    input logic [       RXH_W:0] s_rec_blks,
    input logic                  s_rel_valid,
    input logic [     RXH_W-1:0] s_rel_handle,
    input logic [     RXH_W+3:0] tab_rd,
    input logic                  m_req_valid,
    input logic                  m_req_ready,
    input logic [`OMR_RPD_W-1:0] m_req_desc,
    input logic                  m_ack_valid,
    input logic                  m_ack_ready,
    input logic [`OMR_RPD_W-1:0] m_ack_desc,
    input logic                  m_raw_valid,
    input logic                  m_raw_ready,
    input logic [`OMR_RPD_W-1:0] m_raw_desc
);

  localparam int NBLK = 1 << RXH_W;

  a_take_ok :
  assert property (@(posedge clk) disable iff (rst) take |-> q_ok)
  else $error("omr_rxp_dq_chk: credits taken without both available");

  a_push_room :
  assert property (@(posedge clk) disable iff (rst) s_push_valid |->
      s_push_cls != 2'd3 && q_s_ready[s_push_cls])
  else $error("omr_rxp_dq_chk: class queue %0d pushed while full", s_push_cls);

  a_push_with_take :
  assert property (@(posedge clk) disable iff (rst) s_push_valid == take &&
      (!s_push_valid || cls_take[s_push_cls]))
  else $error("omr_rxp_dq_chk: push without a take of its class in the same cycle");

  a_req_credit :
  assert property (@(posedge clk) disable iff (rst)
      (32'(REQ_Q) - 32'(d_avail[0+:DCR_W])) == 32'(req_count))
  else $error("omr_rxp_dq_chk: request credits do not match the queue");

  a_ack_credit :
  assert property (@(posedge clk) disable iff (rst)
      (32'(ACK_Q) - 32'(d_avail[DCR_W+:DCR_W])) == 32'(ack_count))
  else $error("omr_rxp_dq_chk: ACK credits do not match the queue");

  a_raw_credit :
  assert property (@(posedge clk) disable iff (rst)
      (32'(RAW_Q) - 32'(d_avail[2*DCR_W+:DCR_W])) == 32'(raw_count))
  else $error("omr_rxp_dq_chk: raw credits do not match the queue");

  omr_stream_chk #(
      .W  ($bits(m_req_desc)),
      .MSG("omr_rxp_dq_chk: request descriptor dropped or changed before ready")
  ) a_req_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_req_valid),
      .ready(m_req_ready),
      .data (m_req_desc)
  );

  omr_stream_chk #(
      .W  ($bits(m_ack_desc)),
      .MSG("omr_rxp_dq_chk: ACK descriptor dropped or changed before ready")
  ) a_ack_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_ack_valid),
      .ready(m_ack_ready),
      .data (m_ack_desc)
  );

  omr_stream_chk #(
      .W  ($bits(m_raw_desc)),
      .MSG("omr_rxp_dq_chk: raw descriptor dropped or changed before ready")
  ) a_raw_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_raw_valid),
      .ready(m_raw_ready),
      .data (m_raw_desc)
  );

  a_rec_blks :
  assert property (@(posedge clk) disable iff (rst) s_rec_valid && s_rec_acct |->
      s_rec_blks != '0 && s_rec_cls != 2'd3)
  else $error("omr_rxp_dq_chk: a counted frame of no blocks or no class");

  // Shadow of the handle table: what was recorded for each handle since its last release.
  logic             held    [NBLK];
  logic [RXH_W+3:0] rec     [NBLK];
  logic             rel_q;
  logic [RXH_W+3:0] rel_exp;

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int h = 0; h < NBLK; h++) held[h] <= 1'b0;
      rel_q <= 1'b0;
    end else begin
      rel_q <= 1'b0;
      if (s_rel_valid) begin
        if (!held[s_rel_handle])
          $error(
              "omr_rxp_dq_chk: release of handle %0d not recorded since its last release",
              s_rel_handle
          );
        held[s_rel_handle] <= 1'b0;
        rel_q              <= held[s_rel_handle];
        rel_exp            <= rec[s_rel_handle];
      end
      if (s_rec_valid) begin
        if (held[s_rec_handle] && !(s_rel_valid && s_rel_handle == s_rec_handle))
          $error("omr_rxp_dq_chk: handle %0d recorded twice without a release", s_rec_handle);
        held[s_rec_handle] <= 1'b1;
        rec[s_rec_handle]  <= {s_rec_acct, s_rec_cls, s_rec_blks};
      end
      if (rel_q && tab_rd != rel_exp)
        $error("omr_rxp_dq_chk: handle table returned %0h, recorded %0h", tab_rd, rel_exp);
    end
  end

endmodule

bind omr_rxp_dq omr_rxp_dq_chk #(
    .RXH_W(RXH_W),
    .REQ_Q(REQ_Q),
    .ACK_Q(ACK_Q),
    .RAW_Q(RAW_Q),
    .DCR_W(DCR_W)
) u_omr_rxp_dq_chk (
    .clk         (clk),
    .rst         (rst),
    .q_ok        (q_ok),
    .take        (take),
    .cls_take    (cls_take),
    .s_push_valid(s_push_valid),
    .s_push_cls  (s_push_cls),
    .q_s_ready   (q_s_ready),
    .d_avail     (d_avail),
    .req_count   (req_count),
    .ack_count   (ack_count),
    .raw_count   (raw_count),
    .s_rec_valid (s_rec_valid),
    .s_rec_handle(s_rec_handle),
    .s_rec_acct  (s_rec_acct),
    .s_rec_cls   (s_rec_cls),
    .s_rec_blks  (s_rec_blks),
    .s_rel_valid (s_rel_valid),
    .s_rel_handle(s_rel_handle),
    .tab_rd      (tab_rd),
    .m_req_valid (m_req_valid),
    .m_req_ready (m_req_ready),
    .m_req_desc  (m_req_desc),
    .m_ack_valid (m_ack_valid),
    .m_ack_ready (m_ack_ready),
    .m_ack_desc  (m_ack_desc),
    .m_raw_valid (m_raw_valid),
    .m_raw_ready (m_raw_ready),
    .m_raw_desc  (m_raw_desc)
);
