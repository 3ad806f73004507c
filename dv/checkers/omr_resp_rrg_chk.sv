// omr_resp_rrg_chk: bound checker of omr_resp_rrg (responder read-response generator).
// Credits, counted from the descriptors taken on m_rsphd with the TX frame builder's formula
// ceil((82 + PAYLEN) / 64): never more blocks outstanding than CREDITS and never more returned
// than taken. Pairing: every read-response descriptor (opcode READ_RSP_*) has one key-unit
// request on m_rrd, in the same order and with its PAYLEN as length (at most MAX_MTU); a NAK
// descriptor has no payload and syndrome NAK access or, for a deferred refusal of the table,
// NAK invalid (its order behind the queue's earlier jobs is checked by the table's checker);
// every piece end seen on the gather response stream has an issued packet waiting for it.
// Refusals: each refused packet has one outcome (queued, merged with an earlier queued refusal
// of its entry, or dropped and counted), it is offered to the refusal queue only when the queue
// takes it, and dropped only when the queue is full; a job marked to end issues no packet.
// Channel rules on m_rrd, m_rsphd, m_dn and m_rot (held with a stable payload until taken).
`include "omr_defs.vh"

module omr_resp_rrg_chk #(
    parameter integer QID_W   = 15,
    parameter integer IW      = 8,
    parameter integer MAX_MTU = 4096,
    parameter integer CREDITS = 128
) (
    input logic                 clk,
    input logic                 rst,
    input logic                 m_rrd_valid,
    input logic                 m_rrd_ready,
    input logic [         63:0] m_rrd_va,
    input logic [         12:0] m_rrd_len,
    input logic                 m_rsphd_valid,
    input logic                 m_rsphd_ready,
    input logic [`OMR_HD_W-1:0] m_rsphd_desc,
    input logic                 s_rspcr_valid,
    input logic [          9:0] s_rspcr_amt,
    input logic                 m_dn_valid,
    input logic                 m_dn_ready,
    input logic [       IW-1:0] m_dn_idx,
    input logic                 m_rot_valid,
    input logic                 m_rot_ready,
    input logic [         23:0] m_rot_off,
    input logic                 gm_end,
    input logic                 isq_m_valid,
    input logic                 gm_ref,
    input logic                 ref_merge,
    input logic                 afq_push,
    input logic                 afq_s_ready,
    input logic                 acc_lost,
    input logic                 iss_go,
    input logic                 j_end
);

  a_ref_outcome :
  assert property (@(posedge clk) disable iff (rst) gm_ref |-> $onehot(
      {afq_push, ref_merge, acc_lost}
  ))
  else $error("omr_resp_rrg_chk: a refused packet without exactly one outcome");

  a_afq_taken :
  assert property (@(posedge clk) disable iff (rst) afq_push |-> afq_s_ready)
  else $error("omr_resp_rrg_chk: refusal offered to a full refusal queue");

  a_lost_full :
  assert property (@(posedge clk) disable iff (rst) acc_lost |-> !afq_s_ready)
  else $error("omr_resp_rrg_chk: refusal dropped with room in the refusal queue");

  a_end_no_issue :
  assert property (@(posedge clk) disable iff (rst) iss_go |-> !j_end)
  else $error("omr_resp_rrg_chk: packet issued for a job marked to end");

  a_piece_paired :
  assert property (@(posedge clk) disable iff (rst) gm_end |-> isq_m_valid)
  else $error("omr_resp_rrg_chk: gather response piece without an issued read-response packet");

  wire [7:0] hd_opc = m_rsphd_desc[`OMR_HD_TH+8*`OMR_TH_OPCODE+:8];
  wire [7:0] hd_syn = m_rsphd_desc[`OMR_HD_TH+8*`OMR_TH_SYNDROME+:8];
  wire [12:0] hd_len = m_rsphd_desc[`OMR_HD_PAYLEN+:13];
  wire hd_rsp = hd_opc >= `OMR_OPC_READ_RSP_FIRST && hd_opc <= `OMR_OPC_READ_RSP_ONLY;
  wire hd_go = m_rsphd_valid && m_rsphd_ready;
  wire rrd_go = m_rrd_valid && m_rrd_ready;

  int outstanding;
  int unsigned rrd_len_q[$];
  int unsigned hd_len_q[$];

  always @(posedge clk) begin
    if (rst) begin
      outstanding = 0;
      rrd_len_q.delete();
      hd_len_q.delete();
    end else begin
      if (hd_go) outstanding += (82 + int'(hd_len) + 63) / 64;
      if (s_rspcr_valid) outstanding -= int'(s_rspcr_amt);
      a_cr_bound :
      assert (outstanding <= CREDITS)
      else
        $error(
            "omr_resp_rrg_chk: %0d response blocks outstanding, above %0d", outstanding, CREDITS
        );
      a_cr_return :
      assert (outstanding >= 0)
      else $error("omr_resp_rrg_chk: more response credits returned than taken");
      if (rrd_go) rrd_len_q.push_back(int'(m_rrd_len));
      if (hd_go && hd_rsp) hd_len_q.push_back(int'(hd_len));
      while (rrd_len_q.size() != 0 && hd_len_q.size() != 0) begin
        a_pair_len :
        assert (rrd_len_q[0] == hd_len_q[0])
        else
          $error(
              "omr_resp_rrg_chk: read response PAYLEN %0d paired with a %0d-byte request",
              hd_len_q[0],
              rrd_len_q[0]
          );
        void'(rrd_len_q.pop_front());
        void'(hd_len_q.pop_front());
      end
      a_pair_lag :
      assert (rrd_len_q.size() <= 4 && hd_len_q.size() <= 4)
      else $error("omr_resp_rrg_chk: rrd requests and read-response headers out of step");
    end
  end

  a_rrd_len :
  assert property (@(posedge clk) disable iff (rst) m_rrd_valid |-> 32'(m_rrd_len) <= MAX_MTU)
  else $error("omr_resp_rrg_chk: key-unit request longer than MAX_MTU");

  a_hd_kind :
  assert property (@(posedge clk) disable iff (rst)
      m_rsphd_valid |-> hd_rsp || (hd_opc == `OMR_OPC_ACK && hd_len == 13'd0 &&
      (hd_syn == `OMR_SYN_NAK_ACC || hd_syn == `OMR_SYN_NAK_INV)))
  else $error("omr_resp_rrg_chk: response-class descriptor neither a read response nor a NAK");

  omr_stream_chk #(
      .W  ($bits({m_rrd_va, m_rrd_len})),
      .MSG("omr_resp_rrg_chk: rrd request changed before taken")
  ) a_rrd_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_rrd_valid),
      .ready(m_rrd_ready),
      .data ({m_rrd_va, m_rrd_len})
  );

  omr_stream_chk #(
      .W  ($bits(m_rsphd_desc)),
      .MSG("omr_resp_rrg_chk: rsphd descriptor changed before taken")
  ) a_hd_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_rsphd_valid),
      .ready(m_rsphd_ready),
      .data (m_rsphd_desc)
  );

  omr_stream_chk #(
      .W  ($bits(m_dn_idx)),
      .MSG("omr_resp_rrg_chk: done report changed before taken")
  ) a_dn_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_dn_valid),
      .ready(m_dn_ready),
      .data (m_dn_idx)
  );

  omr_stream_chk #(
      .W  ($bits(m_rot_off)),
      .MSG("omr_resp_rrg_chk: put-back job changed before taken")
  ) a_rot_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_rot_valid),
      .ready(m_rot_ready),
      .data (m_rot_off)
  );

endmodule

bind omr_resp_rrg omr_resp_rrg_chk #(
    .QID_W  (QID_W),
    .IW     (IW),
    .MAX_MTU(MAX_MTU),
    .CREDITS(CREDITS)
) u_omr_resp_rrg_chk (
    .clk          (clk),
    .rst          (rst),
    .m_rrd_valid  (m_rrd_valid),
    .m_rrd_ready  (m_rrd_ready),
    .m_rrd_va     (m_rrd_va),
    .m_rrd_len    (m_rrd_len),
    .m_rsphd_valid(m_rsphd_valid),
    .m_rsphd_ready(m_rsphd_ready),
    .m_rsphd_desc (m_rsphd_desc),
    .s_rspcr_valid(s_rspcr_valid),
    .s_rspcr_amt  (s_rspcr_amt),
    .m_dn_valid   (m_dn_valid),
    .m_dn_ready   (m_dn_ready),
    .m_dn_idx     (m_dn_idx),
    .m_rot_valid  (m_rot_valid),
    .m_rot_ready  (m_rot_ready),
    .m_rot_off    (m_rot_off),
    .gm_end       (gm_end),
    .isq_m_valid  (isq_m_valid),
    .gm_ref       (gm_ref_reg),
    .ref_merge    (ref_merge),
    .afq_push     (afq_push),
    .afq_s_ready  (afq_s_ready),
    .acc_lost     (ev_acc_lost),
    .iss_go       (iss_go),
    .j_end        (j_end_reg)
);
