// omr_txb_chk: bound checker of omr_txb (ports of the TX frame builder).
// Channel rules on every valid/ready port; pairing of each payload stream with its header
// descriptors by frame handle (beat count and last-beat byte count from the PAYLEN of the
// handle's descriptor, contiguous keep; a handle offered only while free, named by one
// descriptor, and freed with its frame's credits); credits
// returned never exceed credits taken by the senders' formula ceil((82 + PAYLEN) / 64), taken
// at the descriptor for a response frame or a request frame without payload and counted at the
// first payload beat for a request frame with payload; raw
// frames fit the TX FIFO; the TX FIFO drops no beat for lack of room; on the MAC port, hold
// rules, no underrun inside a frame, tkeep full but on the last beat and contiguous, tuser only
// on tlast.
`include "omr_defs.vh"

module omr_txb_chk #(
    parameter int DATA_W      = 512,
    parameter int MAX_MTU     = 4096,
    parameter int QID_W       = 15,
    parameter int REQ_CREDITS = 384,
    parameter int RSP_CREDITS = 128
) (
    input logic                  clk,
    input logic                  rst,
    input logic                  s_reqhd_valid,
    input logic                  s_reqhd_ready,
    input logic [ `OMR_HD_W-1:0] s_reqhd_desc,
    input logic                  s_greq_data_valid,
    input logic                  s_greq_data_ready,
    input logic [    DATA_W-1:0] s_greq_data_data,
    input logic [  DATA_W/8-1:0] s_greq_data_keep,
    input logic                  s_greq_data_last,
    input logic                  s_greq_data_err,
    input logic                  s_rsphd_valid,
    input logic                  s_rsphd_ready,
    input logic [ `OMR_HD_W-1:0] s_rsphd_desc,
    input logic                  s_grsp_data_valid,
    input logic                  s_grsp_data_ready,
    input logic [    DATA_W-1:0] s_grsp_data_data,
    input logic [  DATA_W/8-1:0] s_grsp_data_keep,
    input logic                  s_grsp_data_last,
    input logic                  s_grsp_data_err,
    input logic                  s_ackhd_valid,
    input logic                  s_ackhd_ready,
    input logic [ `OMR_HD_W-1:0] s_ackhd_desc,
    input logic                  m_reqcr_valid,
    input logic [           9:0] m_reqcr_amt,
    input logic                  m_rspcr_valid,
    input logic [           9:0] m_rspcr_amt,
    input logic [           9:0] reqcr_init,
    input logic [           9:0] rspcr_init,
    input logic                  m_err_valid,
    input logic                  m_err_ready,
    input logic [     QID_W-1:0] m_err_qid,
    input logic [`OMR_ERR_W-1:0] m_err_code,
    input logic                  txf_overflow,
    input logic                  txf_flushing,
    input logic                  mac_clk,
    input logic                  mac_rst,
    input logic [    DATA_W-1:0] m_axis_tx_tdata,
    input logic [  DATA_W/8-1:0] m_axis_tx_tkeep,
    input logic                  m_axis_tx_tlast,
    input logic                  m_axis_tx_tuser,
    input logic                  m_axis_tx_tvalid,
    input logic                  m_axis_tx_tready,
    // frame handles
    input logic [`OMR_TXH_W-1:0] s_reqhd_hdl,
    input logic [`OMR_TXH_W-1:0] s_rsphd_hdl,
    input logic [`OMR_TXH_W-1:0] s_greq_data_hdl,
    input logic [`OMR_TXH_W-1:0] s_grsp_data_hdl,
    input logic [`OMR_TXH_W-1:0] m_cr_hdl,
    input logic                  m_reqhdl_valid,
    input logic                  m_reqhdl_ready,
    input logic [`OMR_TXH_W-1:0] m_reqhdl_hdl,
    input logic                  m_rsphdl_valid,
    input logic                  m_rsphdl_ready,
    input logic [`OMR_TXH_W-1:0] m_rsphdl_hdl
);

  localparam int KEEP_W = DATA_W / 8;
  localparam int LEN_W = `OMR_FLEN_W;
  localparam int MAX_FRAME = MAX_MTU + `OMR_HDRS_LEN + `OMR_VLAN_LEN + `OMR_CRC_LEN;

  function automatic int need(logic [`OMR_HD_W-1:0] d);
    return (int'(d[`OMR_HD_PAYLEN+:LEN_W]) + 145) >> 6;
  endfunction

  function automatic int need_len(int l);
    return (l + 145) >> 6;
  endfunction

  function automatic bit keep_ok(logic [KEEP_W-1:0] k);
    // contiguous from lane 0 and not empty
    return (k != '0) && ((k & (k + 1'b1)) == '0);
  endfunction

  // ------------------------------------------------------------------------------------------
  // Channel hold rules.
  // ------------------------------------------------------------------------------------------
  omr_stream_chk #(
      .W  ($bits(s_reqhd_desc)),
      .MSG("omr_txb_chk: reqhd valid dropped or descriptor changed before ready")
  ) a_reqhd_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(s_reqhd_valid),
      .ready(s_reqhd_ready),
      .data (s_reqhd_desc)
  );

  omr_stream_chk #(
      .W  ($bits(s_rsphd_desc)),
      .MSG("omr_txb_chk: rsphd valid dropped or descriptor changed before ready")
  ) a_rsphd_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(s_rsphd_valid),
      .ready(s_rsphd_ready),
      .data (s_rsphd_desc)
  );

  omr_stream_chk #(
      .W  ($bits(s_ackhd_desc)),
      .MSG("omr_txb_chk: ackhd valid dropped or descriptor changed before ready")
  ) a_ackhd_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(s_ackhd_valid),
      .ready(s_ackhd_ready),
      .data (s_ackhd_desc)
  );

  omr_stream_chk #(
      .W  ($bits({s_greq_data_data, s_greq_data_keep, s_greq_data_last, s_greq_data_err})),
      .MSG("omr_txb_chk: greq_data valid dropped or beat changed before ready")
  ) a_greq_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(s_greq_data_valid),
      .ready(s_greq_data_ready),
      .data ({s_greq_data_data, s_greq_data_keep, s_greq_data_last, s_greq_data_err})
  );

  omr_stream_chk #(
      .W  ($bits({s_grsp_data_data, s_grsp_data_keep, s_grsp_data_last, s_grsp_data_err})),
      .MSG("omr_txb_chk: grsp_data valid dropped or beat changed before ready")
  ) a_grsp_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(s_grsp_data_valid),
      .ready(s_grsp_data_ready),
      .data ({s_grsp_data_data, s_grsp_data_keep, s_grsp_data_last, s_grsp_data_err})
  );

  omr_stream_chk #(
      .W  ($bits({m_err_qid, m_err_code})),
      .MSG("omr_txb_chk: m_err valid dropped or report changed before ready")
  ) a_err_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_err_valid),
      .ready(m_err_ready),
      .data ({m_err_qid, m_err_code})
  );

  a_err_code :
  assert property (@(posedge clk) disable iff (rst) m_err_valid |-> m_err_code ==
      `OMR_ERR_AXI_GATHER)
  else $error("omr_txb_chk: unexpected error code %0h", m_err_code);

  a_raw_fits :
  assert property (@(posedge clk) disable iff (rst)
      (s_reqhd_valid && s_reqhd_desc[`OMR_HD_RAW]) |->
      int'(s_reqhd_desc[`OMR_HD_PAYLEN+:LEN_W]) <= MAX_FRAME)
  else $error("omr_txb_chk: raw frame longer than the largest frame");

  a_payload_fits :
  assert property (@(posedge clk) disable iff (rst)
      (s_reqhd_valid && !s_reqhd_desc[`OMR_HD_RAW]) |->
      int'(s_reqhd_desc[`OMR_HD_PAYLEN+:LEN_W]) <= MAX_MTU)
  else $error("omr_txb_chk: request payload above MAX_MTU");

  a_rsp_fits :
  assert property (@(posedge clk) disable iff (rst) s_rsphd_valid |->
      int'(s_rsphd_desc[`OMR_HD_PAYLEN+:LEN_W]) <= MAX_FRAME)
  else $error("omr_txb_chk: response frame longer than the largest frame");

  a_init_const :
  assert property (@(posedge clk) disable iff (rst)
      int'(reqcr_init) == REQ_CREDITS && int'(rspcr_init) == RSP_CREDITS)
  else $error("omr_txb_chk: initial credit outputs differ from the parameters");

  // The cut-through TX FIFO also pulses wr_overflow for a frame cut by a flush of its read
  // side (a mac_clk reset); a pulse without a flush in the cycle before is a beat dropped for
  // lack of room.
  a_txf_no_overflow :
  assert property (@(posedge clk) disable iff (rst) txf_overflow |-> $past(txf_flushing))
  else $error("omr_txb_chk: TX FIFO overflow");

  // ------------------------------------------------------------------------------------------
  // Payload pairing by frame handle and credits, per payload class (0 read response, 1
  // request): a handle is taken from the builder's free list, named by one header descriptor
  // and its payload, and comes back with the frame's credits; the payload of a handle matches
  // the PAYLEN of that handle's descriptor.
  // ------------------------------------------------------------------------------------------
  int                    len_h   [2] [int];
  bit                    used_h  [2] [int];
  logic [`OMR_TXH_W-1:0] hd_hdl  [2];
  logic [`OMR_TXH_W-1:0] dt_hdl  [2];
  logic                  ha_fire [2];
  logic [`OMR_TXH_W-1:0] ha_hdl  [2];
  int                    beats   [2];
  int                    out_cr  [2];
  logic                  hd_fire [2];
  logic                  dt_fire [2];
  logic [ `OMR_HD_W-1:0] hd_desc [2];
  logic [    KEEP_W-1:0] dt_keep [2];
  logic                  dt_last [2];
  logic                  cr_valid[2];
  int                    cr_amt  [2];

  assign hd_fire[0]  = s_rsphd_valid && s_rsphd_ready;
  assign hd_fire[1]  = s_reqhd_valid && s_reqhd_ready;
  assign hd_desc[0]  = s_rsphd_desc;
  assign hd_desc[1]  = s_reqhd_desc;
  assign dt_fire[0]  = s_grsp_data_valid && s_grsp_data_ready;
  assign dt_fire[1]  = s_greq_data_valid && s_greq_data_ready;
  assign dt_keep[0]  = s_grsp_data_keep;
  assign dt_keep[1]  = s_greq_data_keep;
  assign dt_last[0]  = s_grsp_data_last;
  assign dt_last[1]  = s_greq_data_last;
  assign cr_valid[0] = m_rspcr_valid;
  assign cr_valid[1] = m_reqcr_valid;
  assign cr_amt[0]   = int'(m_rspcr_amt);
  assign cr_amt[1]   = int'(m_reqcr_amt);
  assign hd_hdl[0]   = s_rsphd_hdl;
  assign hd_hdl[1]   = s_reqhd_hdl;
  assign dt_hdl[0]   = s_grsp_data_hdl;
  assign dt_hdl[1]   = s_greq_data_hdl;
  assign ha_fire[0]  = m_rsphdl_valid && m_rsphdl_ready;
  assign ha_fire[1]  = m_reqhdl_valid && m_reqhdl_ready;
  assign ha_hdl[0]   = m_rsphdl_hdl;
  assign ha_hdl[1]   = m_reqhdl_hdl;

  for (genvar c = 0; c < 2; c++) begin : g_class
    localparam int INIT = (c == 0) ? RSP_CREDITS : REQ_CREDITS;
    always_ff @(posedge clk) begin
      if (rst) begin
        len_h[c].delete();
        used_h[c].delete();
        beats[c]  <= 0;
        out_cr[c] <= 0;
      end else begin
        int oc;
        oc = out_cr[c];
        if (ha_fire[c]) begin
          if (used_h[c].exists(int'(ha_hdl[c]))) begin
            $error("omr_txb_chk: class %0d handle %0d offered while in use", c, ha_hdl[c]);
          end
          used_h[c][int'(ha_hdl[c])] = 1'b1;
        end
        // A response frame's credits are taken before its descriptor; a request frame's with
        // payload before its gather (counted here at its first payload beat, which comes
        // later), one without payload before its descriptor (TX frame builder chapter, Credits).
        if (hd_fire[c] && (c == 0 || int'(hd_desc[c][`OMR_HD_PAYLEN+:LEN_W]) == 0)) begin
          oc = oc + need(hd_desc[c]);
        end
        if (hd_fire[c]) begin
          if (!used_h[c].exists(int'(hd_hdl[c])) || len_h[c].exists(int'(hd_hdl[c]))) begin
            $error("omr_txb_chk: class %0d descriptor with handle %0d not taken or reused", c,
                   hd_hdl[c]);
          end
          len_h[c][int'(hd_hdl[c])] = int'(hd_desc[c][`OMR_HD_PAYLEN+:LEN_W]);
        end
        if (dt_fire[c] && c == 1 && beats[c] == 0 && len_h[c].exists(int'(dt_hdl[c]))) begin
          oc = oc + need_len(len_h[c][int'(dt_hdl[c])]);
        end
        if (cr_valid[c]) begin
          if (!len_h[c].exists(int'(m_cr_hdl))) begin
            $error("omr_txb_chk: class %0d credits returned for handle %0d not in use", c,
                   m_cr_hdl);
          end
          len_h[c].delete(int'(m_cr_hdl));
          used_h[c].delete(int'(m_cr_hdl));
          oc = oc - cr_amt[c];
          if (cr_amt[c] == 0) begin
            $error("omr_txb_chk: class %0d credit return of zero blocks", c);
          end
        end
        if (oc < 0) begin
          $error("omr_txb_chk: class %0d returned more credits than were taken", c);
        end
        if (oc > INIT) begin
          $error("omr_txb_chk: class %0d holds more than its initial credits", c);
        end
        out_cr[c] <= oc;
        if (dt_fire[c]) begin
          if (!dt_last[c] && dt_keep[c] != '1) begin
            $error("omr_txb_chk: class %0d keep not full on a beat before the last", c);
          end
          if (dt_last[c]) begin
            if (!keep_ok(dt_keep[c])) begin
              $error("omr_txb_chk: class %0d last-beat keep not contiguous", c);
            end
            if (!len_h[c].exists(int'(dt_hdl[c]))) begin
              $error("omr_txb_chk: class %0d payload of handle %0d without a descriptor", c,
                     dt_hdl[c]);
            end else begin
              int l;
              l = len_h[c][int'(dt_hdl[c])];
              if ((l + KEEP_W - 1) / KEEP_W != beats[c] + 1 || l - beats[c] * KEEP_W != $countones(
                      dt_keep[c]
                  )) begin
                $error("omr_txb_chk: class %0d payload of %0d beats for PAYLEN %0d", c,
                       beats[c] + 1, l);
              end
            end
            beats[c] <= 0;
          end else begin
            beats[c] <= beats[c] + 1;
          end
        end
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // MAC port (mac_clk).
  // ------------------------------------------------------------------------------------------
  logic in_frame;
  // A reset of the core_clk side seen inside the frame on the MAC side: the TX FIFO's flush
  // then ends that frame with an abort beat, and until the reset has crossed, the MAC side has
  // no beat to give (TX frame builder chapter, TX FIFO), so tvalid may drop inside that frame.
  logic cut_frame;

  always_ff @(posedge mac_clk) begin
    if (mac_rst) begin
      in_frame <= 1'b0;
    end else if (m_axis_tx_tvalid && m_axis_tx_tready) begin
      in_frame <= !m_axis_tx_tlast;
    end
  end

  always_ff @(posedge mac_clk) begin
    if (mac_rst) begin
      cut_frame <= 1'b0;
    end else if (m_axis_tx_tvalid && m_axis_tx_tready && m_axis_tx_tlast) begin
      cut_frame <= 1'b0;
    end else if (rst && (in_frame || m_axis_tx_tvalid)) begin
      cut_frame <= 1'b1;
    end
  end

  omr_stream_chk #(
      .W  ($bits({m_axis_tx_tdata, m_axis_tx_tkeep, m_axis_tx_tlast, m_axis_tx_tuser})),
      .MSG("omr_txb_chk: tvalid dropped or beat changed before tready")
  ) a_tx_hold (
      .clk  (mac_clk),
      .rst  (mac_rst),
      .valid(m_axis_tx_tvalid),
      .ready(m_axis_tx_tready),
      .data ({m_axis_tx_tdata, m_axis_tx_tkeep, m_axis_tx_tlast, m_axis_tx_tuser})
  );

  a_tx_no_underrun :
  assert property (@(posedge mac_clk) disable iff (mac_rst)
      in_frame && !cut_frame && !rst && m_axis_tx_tready |-> m_axis_tx_tvalid)
  else $error("omr_txb_chk: tvalid low inside a frame while tready is high");

  a_tx_keep_full :
  assert property (@(posedge mac_clk) disable iff (mac_rst)
      m_axis_tx_tvalid && !m_axis_tx_tlast |-> m_axis_tx_tkeep == '1)
  else $error("omr_txb_chk: tkeep not full before the last beat");

  a_tx_keep_last :
  assert property (@(posedge mac_clk) disable iff (mac_rst)
      m_axis_tx_tvalid && m_axis_tx_tlast && !m_axis_tx_tuser |-> keep_ok(
      m_axis_tx_tkeep
  ))
  else $error("omr_txb_chk: last-beat tkeep not contiguous from lane 0");

  a_tx_user_last :
  assert property (@(posedge mac_clk) disable iff (mac_rst)
      m_axis_tx_tvalid && m_axis_tx_tuser |-> m_axis_tx_tlast)
  else $error("omr_txb_chk: tuser without tlast");

endmodule

bind omr_txb omr_txb_chk #(
    .DATA_W     (DATA_W),
    .MAX_MTU    (MAX_MTU),
    .QID_W      (QID_W),
    .REQ_CREDITS(REQ_CREDITS),
    .RSP_CREDITS(RSP_CREDITS)
) u_omr_txb_chk (
    .clk              (clk),
    .rst              (rst),
    .s_reqhd_valid    (s_reqhd_valid),
    .s_reqhd_ready    (s_reqhd_ready),
    .s_reqhd_desc     (s_reqhd_desc),
    .s_greq_data_valid(s_greq_data_valid),
    .s_greq_data_ready(s_greq_data_ready),
    .s_greq_data_data (s_greq_data_data),
    .s_greq_data_keep (s_greq_data_keep),
    .s_greq_data_last (s_greq_data_last),
    .s_greq_data_err  (s_greq_data_err),
    .s_rsphd_valid    (s_rsphd_valid),
    .s_rsphd_ready    (s_rsphd_ready),
    .s_rsphd_desc     (s_rsphd_desc),
    .s_grsp_data_valid(s_grsp_data_valid),
    .s_grsp_data_ready(s_grsp_data_ready),
    .s_grsp_data_data (s_grsp_data_data),
    .s_grsp_data_keep (s_grsp_data_keep),
    .s_grsp_data_last (s_grsp_data_last),
    .s_grsp_data_err  (s_grsp_data_err),
    .s_ackhd_valid    (s_ackhd_valid),
    .s_ackhd_ready    (s_ackhd_ready),
    .s_ackhd_desc     (s_ackhd_desc),
    .m_reqcr_valid    (m_reqcr_valid),
    .m_reqcr_amt      (m_reqcr_amt),
    .m_rspcr_valid    (m_rspcr_valid),
    .m_rspcr_amt      (m_rspcr_amt),
    .reqcr_init       (reqcr_init),
    .rspcr_init       (rspcr_init),
    .m_err_valid      (m_err_valid),
    .m_err_ready      (m_err_ready),
    .m_err_qid        (m_err_qid),
    .m_err_code       (m_err_code),
    .txf_overflow     (txf_overflow),
    .txf_flushing     (!u_txf.w_normal || u_txf.w_flush_start),
    .mac_clk          (mac_clk),
    .mac_rst          (mac_rst),
    .m_axis_tx_tdata  (m_axis_tx_tdata),
    .m_axis_tx_tkeep  (m_axis_tx_tkeep),
    .m_axis_tx_tlast  (m_axis_tx_tlast),
    .m_axis_tx_tuser  (m_axis_tx_tuser),
    .m_axis_tx_tvalid (m_axis_tx_tvalid),
    .m_axis_tx_tready (m_axis_tx_tready),
    .s_reqhd_hdl      (s_reqhd_hdl),
    .s_rsphd_hdl      (s_rsphd_hdl),
    .s_greq_data_hdl  (s_greq_data_hdl),
    .s_grsp_data_hdl  (s_grsp_data_hdl),
    .m_cr_hdl         (cr_hdl),
    .m_reqhdl_valid   (m_reqhdl_valid),
    .m_reqhdl_ready   (m_reqhdl_ready),
    .m_reqhdl_hdl     (m_reqhdl_hdl),
    .m_rsphdl_valid   (m_rsphdl_valid),
    .m_rsphdl_ready   (m_rsphdl_ready),
    .m_rsphdl_hdl     (m_rsphdl_hdl)
);
