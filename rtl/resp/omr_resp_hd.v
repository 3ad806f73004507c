// omr_resp_hd: header descriptor of a responder frame from the queue's ACK addressing fields.
// Function: builds the TX frame builder's header descriptor of an ACK, NAK or read response:
//   the transport header (opcode, destination QPN = the remote QPN of the ACK fields, PSN and,
//   with syn_en, MSN and syndrome; every other header byte zero, as the Transport format
//   chapter sends fields an opcode does not use) and the addressing (remote MAC and IP, UDP
//   source port, TOS, 802.1Q tag with PCP from the ACK fields, DEI zero), payload length and
//   queue. The ACK addressing fields are the 144 bits the context's static group gives the
//   responder: [2:0] PCP, [14:3] VID, [15] VLAN, [63:16] MAC, [95:64] IP, [111:96] UDP source
//   port, [135:112] remote QPN, [143:136] TOS.
// Latency: combinational.
// Handshakes: none.
`include "omr_defs.vh"

module omr_resp_hd #(
    parameter integer QID_W = 15  // queue index width
) (
    input  wire [          7:0] opc,     // opcode
    input  wire [         23:0] psn,     // PSN
    input  wire                 syn_en,  // send MSN and syndrome (ACK and NAK)
    input  wire [         23:0] msn,     // MSN
    input  wire [          7:0] syn,     // syndrome
    input  wire [        143:0] cxa,     // ACK addressing fields
    input  wire [         12:0] paylen,  // payload bytes
    input  wire [    QID_W-1:0] qid,     // queue
    output reg  [`OMR_HD_W-1:0] hd       // header descriptor
);

  generate
    if (QID_W < 1 || QID_W > `OMR_QIDF_W) begin : g_bad_qid_w
      $error("omr_resp_hd: QID_W must be 1 to OMR_QIDF_W");
    end
  endgenerate

  wire [         23:0] rqpn = cxa[112+:24];
  reg  [`OMR_TH_W-1:0] th;

  always @* begin
    th                        = {`OMR_TH_W{1'b0}};
    th[8*`OMR_TH_OPCODE+:8]   = opc;
    th[8*`OMR_TH_DQPN+:8]     = rqpn[23:16];
    th[8*(`OMR_TH_DQPN+1)+:8] = rqpn[15:8];
    th[8*(`OMR_TH_DQPN+2)+:8] = rqpn[7:0];
    th[8*`OMR_TH_PSN+:8]      = psn[23:16];
    th[8*(`OMR_TH_PSN+1)+:8]  = psn[15:8];
    th[8*(`OMR_TH_PSN+2)+:8]  = psn[7:0];
    if (syn_en) begin
      th[8*`OMR_TH_MSN+:8]      = msn[23:16];
      th[8*(`OMR_TH_MSN+1)+:8]  = msn[15:8];
      th[8*(`OMR_TH_MSN+2)+:8]  = msn[7:0];
      th[8*`OMR_TH_SYNDROME+:8] = syn;
    end
  end

  always @* begin
    hd                           = {`OMR_HD_W{1'b0}};
    hd[`OMR_HD_TH+:`OMR_TH_W]    = th;
    hd[`OMR_HD_DMAC+:48]         = cxa[16+:48];
    hd[`OMR_HD_DIP+:32]          = cxa[64+:32];
    hd[`OMR_HD_SPORT+:16]        = cxa[96+:16];
    hd[`OMR_HD_TOS+:8]           = cxa[136+:8];
    // 802.1Q tag control: PCP in [15:13], DEI zero, VID in [11:0].
    hd[`OMR_HD_VTCI+:16]         = {cxa[0+:3], 1'b0, cxa[3+:12]};
    hd[`OMR_HD_VLAN]             = cxa[15];
    hd[`OMR_HD_RAW]              = 1'b0;
    hd[`OMR_HD_PAYLEN+:13]       = paylen;
    hd[`OMR_HD_QID+:`OMR_QIDF_W] = {{(`OMR_QIDF_W - QID_W) {1'b0}}, qid};
  end

endmodule
