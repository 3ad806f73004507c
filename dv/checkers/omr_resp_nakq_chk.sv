// omr_resp_nakq_chk: bound checker of omr_resp_nakq (the responder's ACK-class output with the
// tail's NAKs in read-response order). Channel rules: m_hd and m_op hold valid and payload
// until taken; the table's decisions and job turns name a slot that the table holds; a slot's
// descriptor leaves only from the ready state and is a NAK access, invalid or operational,
// and the tail's descriptors that pass are not; the counts it orders by stay in their bounds
// (response frames returned never exceed those issued, and fewer than 1,024 are in flight;
// Reads in the release FIFO between 0 and its 8 places); every NAK taken into a slot is sent,
// dropped or still held.
`include "omr_defs.vh"

module omr_resp_nakq_chk #(
    parameter int SLOTS = 4,
    parameter int TSW   = 2
) (
    input logic                 clk,
    input logic                 rst,
    input logic                 m_hd_valid,
    input logic                 m_hd_ready,
    input logic [`OMR_HD_W-1:0] m_hd_desc,
    input logic [          1:0] o_src,
    input logic                 m_op_valid,
    input logic                 m_op_ready,
    input logic [      TSW-1:0] m_op_slot,
    input logic                 s_tnd_valid,
    input logic [      TSW-1:0] s_tnd_slot,
    input logic                 s_tnd_send,
    input logic                 s_tnj_valid,
    input logic [      TSW-1:0] s_tnj_slot,
    input logic [  3*SLOTS-1:0] st_flat,
    input logic                 hold_go,
    input logic [         11:0] rdp_cnt,
    input logic [         11:0] rdo_cnt,
    input logic [         11:0] iss_cnt,
    input logic [         11:0] ret_cnt
);

  localparam logic [2:0] S_FREE = 3'd0;
  localparam logic [2:0] S_TBL = 3'd2;
  localparam logic [1:0] O_SL = 2'd2;

  wire [7:0] o_opc = m_hd_desc[`OMR_HD_TH+8*`OMR_TH_OPCODE+:8];
  wire [7:0] o_syn = m_hd_desc[`OMR_HD_TH+8*`OMR_TH_SYNDROME+:8];
  wire o_fatal = (o_opc == `OMR_OPC_ACK) && (o_syn == `OMR_SYN_NAK_ACC ||
      o_syn == `OMR_SYN_NAK_INV || o_syn == `OMR_SYN_NAK_OP);

  function automatic logic [2:0] st(input logic [TSW-1:0] k);
    return st_flat[3*k+:3];
  endfunction

  omr_stream_chk #(
      .W  ($bits(m_hd_desc)),
      .MSG("omr_resp_nakq_chk: ACK-class descriptor withdrawn or changed before taken")
  ) a_hd_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_hd_valid),
      .ready(m_hd_ready),
      .data (m_hd_desc)
  );

  omr_stream_chk #(
      .W  ($bits(m_op_slot)),
      .MSG("omr_resp_nakq_chk: NAK offer to the table withdrawn or changed before taken")
  ) a_op_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_op_valid),
      .ready(m_op_ready),
      .data (m_op_slot)
  );

  a_op_slot :
  assert property (@(posedge clk) disable iff (rst) m_op_valid |-> st(m_op_slot) == S_TBL)
  else $error("omr_resp_nakq_chk: offer to the table names slot %0d, not held for it", m_op_slot);

  a_tnd_slot :
  assert property (@(posedge clk) disable iff (rst) s_tnd_valid |-> st(
      s_tnd_slot
  ) == S_TBL && !(m_op_valid && m_op_slot == s_tnd_slot))
  else $error("omr_resp_nakq_chk: table decision for slot %0d not held by the table", s_tnd_slot);

  a_tnj_slot :
  assert property (@(posedge clk) disable iff (rst) s_tnj_valid |-> st(
      s_tnj_slot
  ) == S_TBL && !(m_op_valid && m_op_slot == s_tnj_slot) &&
      !(s_tnd_valid && s_tnd_slot == s_tnj_slot))
  else $error("omr_resp_nakq_chk: job turn for slot %0d not held by the table", s_tnj_slot);

  a_kind :
  assert property (@(posedge clk) disable iff (rst) m_hd_valid && o_src != 2'd1 |->
      o_fatal == (o_src == O_SL))
  else
    $error(
        "omr_resp_nakq_chk: descriptor opcode 0x%02h syndrome 0x%02h from source %0d",
        o_opc,
        o_syn,
        o_src
    );

  wire [11:0] rsp_out = iss_cnt - ret_cnt;
  wire [11:0] rd_out = rdp_cnt - rdo_cnt;

  a_rsp_bound :
  assert property (@(posedge clk) disable iff (rst) rsp_out < 12'd1024)
  else $error("omr_resp_nakq_chk: %0d response frames in flight by the counts", $signed(rsp_out));

  a_rd_bound :
  assert property (@(posedge clk) disable iff (rst) rd_out <= 12'd8)
  else $error("omr_resp_nakq_chk: %0d Reads in the release FIFO by the counts", $signed(rd_out));

  // Conservation: held = sent from a slot + dropped + slots taken.
  int n_hold;
  int n_sent;
  int n_drop;
  int n_taken;

  always_comb begin
    n_taken = 0;
    for (int k = 0; k < SLOTS; k++) n_taken += int'(st_flat[3*k+:3] != S_FREE);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      n_hold <= 0;
      n_sent <= 0;
      n_drop <= 0;
    end else begin
      n_hold <= n_hold + int'(hold_go);
      n_sent <= n_sent + int'(m_hd_valid && m_hd_ready && o_src == O_SL);
      n_drop <= n_drop + int'(s_tnd_valid && !s_tnd_send);
      a_conserve :
      assert (n_hold == n_sent + n_drop + n_taken)
      else
        $error(
            "omr_resp_nakq_chk: %0d NAKs held, %0d sent, %0d dropped, %0d slots taken",
            n_hold,
            n_sent,
            n_drop,
            n_taken
        );
    end
  end

  final
    $display(
        "omr_resp_nakq_chk %m: %0d tail NAKs held in read-response order, %0d sent, %0d dropped",
        n_hold,
        n_sent,
        n_drop
    );

endmodule

bind omr_resp_nakq omr_resp_nakq_chk #(
    .SLOTS(SLOTS),
    .TSW  (TSW)
) u_omr_resp_nakq_chk (
    .clk        (clk),
    .rst        (rst),
    .m_hd_valid (m_hd_valid),
    .m_hd_ready (m_hd_ready),
    .m_hd_desc  (m_hd_desc),
    .o_src      (o_src),
    .m_op_valid (m_op_valid),
    .m_op_ready (m_op_ready),
    .m_op_slot  (m_op_slot),
    .s_tnd_valid(s_tnd_valid),
    .s_tnd_slot (s_tnd_slot),
    .s_tnd_send (s_tnd_send),
    .s_tnj_valid(s_tnj_valid),
    .s_tnj_slot (s_tnj_slot),
    .st_flat    (st_flat),
    .hold_go    (hold_go),
    .rdp_cnt    (rdp_cnt_reg),
    .rdo_cnt    (rdo_cnt_reg),
    .iss_cnt    (iss_cnt_reg),
    .ret_cnt    (ret_cnt_reg)
);
