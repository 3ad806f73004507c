// omr_tb_retx_trace: with +retx_trace=1, prints one line per event of one instance's requester
// retransmission (connected by hierarchical reference in omr_tb_top): window records taken,
// ACK/NAK/read-response descriptors taken, timer events taken by admission (arm events and
// wheel expiries), each event finished by the processing stage with the requester RX group's
// UNA_PSN, timer bits and deadline before and after it, wheel links and scheduler kicks.
// +retx_trace_q=<queue> limits the lines to one queue. It reads only and checks nothing: it is
// a diagnostic for tracing a retransmit timeout to its cause. Lines start with RETXTRACE.
module omr_tb_retx_trace #(
    parameter int QP_W  = 14,
    parameter int QID_W = 15
) (
    input logic                             clk,
    input longint unsigned                  cycle,
    input logic            [          15:0] now_tick,
    // window records
    input logic                             wrec_go,
    input logic            [     QID_W-1:0] wrec_qid,
    input logic            [          23:0] wrec_first,
    input logic            [          23:0] wrec_last,
    input logic            [           7:0] wrec_opc,
    // RX descriptors
    input logic                             ack_go,
    input logic            [`OMR_RPD_W-1:0] ack_desc,
    // timer events into admission
    input logic                             tev_go,
    input logic                             tev_arm,
    input logic                             tev_nopsn,
    input logic            [     QID_W-1:0] tev_qid,
    // processing finish
    input logic                             fin,
    input logic            [           2:0] fin_kind,
    input logic            [     QID_W-1:0] fin_qid,
    input logic            [          23:0] fin_a,
    input logic            [         127:0] fin_grp_old,
    input logic                             fin_we,
    input logic            [         127:0] fin_grp_new,
    input logic                             fin_rwd,
    input logic            [          23:0] fin_rwd_psn,
    input logic                             fin_tmo,
    input logic                             fin_idle,
    // wheel links and kicks
    input logic                             link_go,
    input logic            [        QP_W:0] link_ent,
    input logic            [          15:0] link_dl,
    input logic                             kick_go,
    input logic            [     QID_W-1:0] kick_qid
);
  int on = 0;
  int only_q = -1;
  initial begin
    void'($value$plusargs("retx_trace=%d", on));
    void'($value$plusargs("retx_trace_q=%d", only_q));
  end

  function automatic bit pick(int q);
    return on != 0 && (only_q < 0 || only_q == q);
  endfunction

  logic [QID_W-1:0] ack_q;
  logic [      7:0] ack_opc;
  logic [     23:0] ack_psn;
  logic [      7:0] ack_syn;
  assign ack_q = ack_desc[`OMR_RPD_QID+:QID_W];
  assign ack_opc = ack_desc[`OMR_RPD_TH+8*`OMR_TH_OPCODE+:8];
  assign ack_psn = {
    ack_desc[`OMR_RPD_TH+8*`OMR_TH_PSN+:8],
    ack_desc[`OMR_RPD_TH+8*(`OMR_TH_PSN+1)+:8],
    ack_desc[`OMR_RPD_TH+8*(`OMR_TH_PSN+2)+:8]
  };
  assign ack_syn = ack_desc[`OMR_RPD_TH+8*`OMR_TH_SYNDROME+:8];

  // Requester RX group: UNA_PSN [23:0], TMR_DEADLINE [95:80], TMR_ARMED [96], TMR_QUEUED [98].
  function automatic string grp_str(logic [127:0] g);
    return $sformatf("una=%06h armed=%0d queued=%0d dl=%0d", g[23:0], g[96], g[98], g[95:80]);
  endfunction

  always @(posedge clk) begin
    if (wrec_go && pick(int'(wrec_qid)))
      $display(
          "RETXTRACE c=%0d t=%0d q=%0d WREC first=%06h last=%06h opc=%02h",
          cycle,
          now_tick,
          wrec_qid,
          wrec_first,
          wrec_last,
          wrec_opc
      );
    if (ack_go && pick(int'(ack_q)))
      $display(
          "RETXTRACE c=%0d t=%0d q=%0d RXDESC opc=%02h psn=%06h syn=%02h",
          cycle,
          now_tick,
          ack_q,
          ack_opc,
          ack_psn,
          ack_syn
      );
    if (tev_go && pick(int'(tev_qid)))
      $display(
          "RETXTRACE c=%0d t=%0d q=%0d TEV %s",
          cycle,
          now_tick,
          tev_qid,
          tev_arm ? (tev_nopsn ? "arm from the pending set" : "arm") : "expiry"
      );
    if (fin && pick(int'(fin_qid)))
      $display(
          "RETXTRACE c=%0d t=%0d q=%0d FIN kind=%0d a=%06h old: %s new: %s%s%s%s",
          cycle,
          now_tick,
          fin_qid,
          fin_kind,
          fin_a,
          grp_str(
              fin_grp_old
          ),
          fin_we ? grp_str(
              fin_grp_new
          ) : "(no write)",
          fin_rwd ? $sformatf(
              " REWIND psn=%06h", fin_rwd_psn
          ) : "",
          fin_tmo ? " TIMEOUT" : "",
          fin_idle ? " DUE, NOTHING SENT UNACKNOWLEDGED (UNA_PSN = NPSN): WATCH" : ""
      );
    if (link_go && pick(int'(link_ent[QP_W-1:0])))
      $display(
          "RETXTRACE c=%0d t=%0d q=%0d LINK kind=%0d dl=%0d",
          cycle,
          now_tick,
          link_ent[QP_W-1:0],
          link_ent[QP_W],
          link_dl
      );
    if (kick_go && pick(int'(kick_qid)))
      $display("RETXTRACE c=%0d t=%0d q=%0d KICK", cycle, now_tick, kick_qid);
  end
endmodule
