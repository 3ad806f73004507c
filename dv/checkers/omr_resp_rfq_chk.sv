// omr_resp_rfq_chk: bound checker of omr_resp_rfq (refusal output of the read-request table).
// A refusal is taken only with room in both outputs; each output holds its payload until
// taken; the descriptor is a NAK invalid without payload; the two outputs carry the same
// number of refusals: one OMR_ERR_REM_INV report per refusal, one descriptor per refusal
// taken with s_nak (the others' NAKs are deferred in the table's job order).
`include "omr_defs.vh"

module omr_resp_rfq_chk #(
    parameter int QID_W = 15
) (
    input logic                  clk,
    input logic                  rst,
    input logic                  s_valid,
    input logic                  s_ready,
    input logic                  s_nak,
    input logic                  hd_ready,
    input logic                  err_ready,
    input logic                  m_hd_valid,
    input logic                  m_hd_ready,
    input logic [ `OMR_HD_W-1:0] m_hd_desc,
    input logic                  m_err_valid,
    input logic                  m_err_ready,
    input logic [     QID_W-1:0] m_err_qid,
    input logic [`OMR_ERR_W-1:0] m_err_code
);

  a_take_room :
  assert property (@(posedge clk) disable iff (rst) s_valid && s_ready |->
      err_ready && (hd_ready || !s_nak))
  else $error("omr_resp_rfq_chk: refusal taken without room in both outputs");

  omr_stream_chk #(
      .W  ($bits(m_hd_desc)),
      .MSG("omr_resp_rfq_chk: NAK descriptor changed before taken")
  ) a_hd_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_hd_valid),
      .ready(m_hd_ready),
      .data (m_hd_desc)
  );

  omr_stream_chk #(
      .W  ($bits(m_err_qid)),
      .MSG("omr_resp_rfq_chk: error report changed before taken")
  ) a_err_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_err_valid),
      .ready(m_err_ready),
      .data (m_err_qid)
  );

  a_hd_kind :
  assert property (@(posedge clk) disable iff (rst)
      m_hd_valid |-> m_hd_desc[`OMR_HD_TH+8*`OMR_TH_OPCODE+:8] == `OMR_OPC_ACK &&
      m_hd_desc[`OMR_HD_TH+8*`OMR_TH_SYNDROME+:8] == `OMR_SYN_NAK_INV &&
      m_hd_desc[`OMR_HD_PAYLEN+:13] == 13'd0)
  else $error("omr_resp_rfq_chk: refusal descriptor is not a NAK invalid without payload");

  a_err_code :
  assert property (@(posedge clk) disable iff (rst) m_err_valid |-> m_err_code == `OMR_ERR_REM_INV)
  else $error("omr_resp_rfq_chk: refusal error code is not OMR_ERR_REM_INV");

  // Refusals taken, descriptors taken and reports taken: neither output runs ahead of the
  // input, and neither lags by more than its two buffer places.
  int n_in;
  int n_nak;
  int n_hd;
  int n_err;

  always_ff @(posedge clk) begin
    if (rst) begin
      n_in  <= 0;
      n_nak <= 0;
      n_hd  <= 0;
      n_err <= 0;
    end else begin
      n_in  <= n_in + int'(s_valid && s_ready);
      n_nak <= n_nak + int'(s_valid && s_ready && s_nak);
      n_hd  <= n_hd + int'(m_hd_valid && m_hd_ready);
      n_err <= n_err + int'(m_err_valid && m_err_ready);
      a_count :
      assert (n_hd <= n_nak && n_err <= n_in && n_nak - n_hd <= 2 && n_in - n_err <= 2)
      else
        $error(
            "omr_resp_rfq_chk: %0d refusals (%0d with NAK) taken, %0d NAKs, %0d reports out",
            n_in,
            n_nak,
            n_hd,
            n_err
        );
    end
  end

endmodule

bind omr_resp_rfq omr_resp_rfq_chk #(
    .QID_W(QID_W)
) u_omr_resp_rfq_chk (
    .clk        (clk),
    .rst        (rst),
    .s_valid    (s_valid),
    .s_ready    (s_ready),
    .s_nak      (s_nak),
    .hd_ready   (hd_ready),
    .err_ready  (err_ready),
    .m_hd_valid (m_hd_valid),
    .m_hd_ready (m_hd_ready),
    .m_hd_desc  (m_hd_desc),
    .m_err_valid(m_err_valid),
    .m_err_ready(m_err_ready),
    .m_err_qid  (m_err_qid),
    .m_err_code (m_err_code)
);
