// omr_resp_rfq: refusal output of the responder's read-request table.
// Function: turns a Read the table refuses (table full, depth exceeded, duplicate outside the
//   window) into an OMR_ERR_REM_INV error report for the error controller and, with s_nak (the
//   queue holds no table entry), a NAK invalid header descriptor (PSN = the Read's, MSN = RMSN
//   at the Read, addressing from the queue's ACK fields, built by omr_resp_hd) for the ACK
//   class. The ACK class needs no TX buffer credits, so a refusal waits only on the ACK output
//   (omr_resp_nakq) and the error port.
// Latency: one cycle from s_ to both outputs.
// Handshakes: s_ valid/ready (taken when the report buffer, and with s_nak the descriptor
//   buffer, has room; s_ready is the buffers' registered readies selected by s_nak); m_hd and
//   m_err valid/ready from skid buffers.
`include "omr_defs.vh"

module omr_resp_rfq #(
    parameter integer QID_W = 15
) (
    input  wire                  clk,          // clock
    input  wire                  rst,          // synchronous reset, active high
    // refusals from the table
    input  wire                  s_valid,      // refusal offered
    output wire                  s_ready,      // taken
    input  wire [     QID_W-1:0] s_qid,        // queue
    input  wire [          23:0] s_psn,        // PSN of the refused Read
    input  wire [          23:0] s_msn,        // responder MSN
    input  wire [         143:0] s_cxa,        // ACK addressing fields
    input  wire                  s_nak,        // send the NAK (else the error report only)
    // NAK descriptor, to the ACK output
    output wire                  m_hd_valid,   // descriptor offered
    input  wire                  m_hd_ready,   // taken
    output wire [ `OMR_HD_W-1:0] m_hd_desc,    // header descriptor, no payload
    // error report
    output wire                  m_err_valid,  // report offered
    input  wire                  m_err_ready,  // taken
    output wire [     QID_W-1:0] m_err_qid,    // queue
    output wire [`OMR_ERR_W-1:0] m_err_code    // OMR_ERR_REM_INV
);

  generate
    if (QID_W < 1 || QID_W > `OMR_QIDF_W) begin : g_bad_qid_w
      $error("omr_resp_rfq: QID_W must be 1 to OMR_QIDF_W");
    end
  endgenerate

  wire                 hd_ready;
  wire                 err_ready;
  wire                 take;
  wire [`OMR_HD_W-1:0] hd;

  assign s_ready = err_ready && (hd_ready || !s_nak);
  assign take    = s_valid && s_ready;

  // NAK invalid: PSN = the Read's, MSN = RMSN at the Read, addressing from the ACK fields, no
  // payload.
  omr_resp_hd #(
      .QID_W(QID_W)
  ) u_hd (
      .opc   (`OMR_OPC_ACK),
      .psn   (s_psn),
      .syn_en(1'b1),
      .msn   (s_msn),
      .syn   (`OMR_SYN_NAK_INV),
      .cxa   (s_cxa),
      .paylen(13'd0),
      .qid   (s_qid),
      .hd    (hd)
  );

  omr_skid_buf #(
      .WIDTH(`OMR_HD_W)
  ) u_hd_buf (
      .clk    (clk),
      .rst    (rst),
      .s_valid(take && s_nak),
      .s_ready(hd_ready),
      .s_data (hd),
      .m_valid(m_hd_valid),
      .m_ready(m_hd_ready),
      .m_data (m_hd_desc)
  );

  omr_skid_buf #(
      .WIDTH(QID_W)
  ) u_err_buf (
      .clk    (clk),
      .rst    (rst),
      .s_valid(take),
      .s_ready(err_ready),
      .s_data (s_qid),
      .m_valid(m_err_valid),
      .m_ready(m_err_ready),
      .m_data (m_err_qid)
  );

  assign m_err_code = `OMR_ERR_REM_INV;

endmodule
