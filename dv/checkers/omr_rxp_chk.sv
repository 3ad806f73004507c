// omr_rxp_chk: bound checker of omr_rxp (ports of the RX parser).
// Hold rules on the dispatch and read-request channels; read offsets beat-aligned; read data
// never outruns read requests; a frame is freed only after it was dispatched, and only once
// (from any of the three release inputs); accept writes only after the accept table's reset
// sweep; one register access at a time, answered within 64 cycles; the MAC's keep contiguous
// on the last beat and full before it, tuser only with tlast; a raw descriptor names a raw
// queue (NUM_QP to NUM_QP + NUM_RAW - 1) and consistent check bits (a hash or an IP_OK only for
// IPv4, L4_OK only with L4_CK, UDP and TCP not both, no L4 header for a fragment).
`include "omr_defs.vh"

module omr_rxp_chk #(
    parameter int DATA_W  = 512,
    parameter int RXH_W   = 8,
    parameter int NUM_QP  = 16384,
    parameter int NUM_RAW = 64
) (
    input logic                   clk,
    input logic                   rst,
    input logic                   m_req_valid,
    input logic                   m_req_ready,
    input logic [ `OMR_RPD_W-1:0] m_req_desc,
    input logic                   m_ack_valid,
    input logic                   m_ack_ready,
    input logic [ `OMR_RPD_W-1:0] m_ack_desc,
    input logic                   m_raw_valid,
    input logic                   m_raw_ready,
    input logic [ `OMR_RPD_W-1:0] m_raw_desc,
    input logic                   s_rxb_rd_valid,
    input logic                   s_rxb_rd_ready,
    input logic [      RXH_W-1:0] s_rxb_rd_handle,
    input logic [`OMR_FLEN_W-1:0] s_rxb_rd_off,
    input logic                   m_rxb_rd_valid,
    input logic                   s_rxb_free_valid,
    input logic [      RXH_W-1:0] s_rxb_free_handle,
    input logic                   s_free_resp_valid,
    input logic [      RXH_W-1:0] s_free_resp_handle,
    input logic                   s_free_retx_valid,
    input logic [      RXH_W-1:0] s_free_retx_handle,
    input logic                   s_accept_valid,
    input logic                   acc_ready,
    input logic                   s_reg_valid,
    input logic                   m_reg_ack,
    input logic                   mac_clk,
    input logic                   mac_rst,
    input logic [   DATA_W/8-1:0] s_axis_rx_tkeep,
    input logic                   s_axis_rx_tlast,
    input logic                   s_axis_rx_tuser,
    input logic                   s_axis_rx_tvalid
);

  localparam int KEEP_W = DATA_W / 8;
  localparam int NBLK = 1 << RXH_W;

  logic [15:0] raw_qid;
  logic [ 7:0] raw_chk;
  assign raw_qid = m_raw_desc[`OMR_RPD_QID+:16];
  assign raw_chk = m_raw_desc[`OMR_RPD_TH+8*`OMR_RTH_CHK+:8];

  a_raw_qid :
  assert property (@(posedge clk) disable iff (rst) m_raw_valid |->
      raw_qid >= 16'(NUM_QP) && raw_qid < 16'(NUM_QP + NUM_RAW))
  else $error("omr_rxp_chk: raw descriptor with queue %0d outside the raw queues", raw_qid);

  a_raw_chk :
  assert property (@(posedge clk) disable iff (rst) m_raw_valid |->
      (raw_chk[`OMR_RCHK_IP4] || (raw_chk == 8'd0)) &&
      (!raw_chk[`OMR_RCHK_L4_OK] || raw_chk[`OMR_RCHK_L4_CK]) &&
      (!raw_chk[`OMR_RCHK_L4_CK] || raw_chk[`OMR_RCHK_UDP] || raw_chk[`OMR_RCHK_TCP]) &&
      !(raw_chk[`OMR_RCHK_UDP] && raw_chk[`OMR_RCHK_TCP]) &&
      !(raw_chk[`OMR_RCHK_FRAG] && (raw_chk[`OMR_RCHK_UDP] || raw_chk[`OMR_RCHK_TCP])))
  else $error("omr_rxp_chk: raw descriptor with inconsistent check bits 0x%02h", raw_chk);

  omr_stream_chk #(
      .W  ($bits(m_req_desc)),
      .MSG("omr_rxp_chk: m_req valid dropped or descriptor changed before ready")
  ) a_req_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_req_valid),
      .ready(m_req_ready),
      .data (m_req_desc)
  );

  omr_stream_chk #(
      .W  ($bits(m_ack_desc)),
      .MSG("omr_rxp_chk: m_ack valid dropped or descriptor changed before ready")
  ) a_ack_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_ack_valid),
      .ready(m_ack_ready),
      .data (m_ack_desc)
  );

  omr_stream_chk #(
      .W  ($bits(m_raw_desc)),
      .MSG("omr_rxp_chk: m_raw valid dropped or descriptor changed before ready")
  ) a_raw_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_raw_valid),
      .ready(m_raw_ready),
      .data (m_raw_desc)
  );

  omr_stream_chk #(
      .W  ($bits({s_rxb_rd_handle, s_rxb_rd_off})),
      .MSG("omr_rxp_chk: read request dropped or changed before ready")
  ) a_rd_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(s_rxb_rd_valid),
      .ready(s_rxb_rd_ready),
      .data ({s_rxb_rd_handle, s_rxb_rd_off})
  );

  a_rd_aligned :
  assert property (@(posedge clk) disable iff (rst) s_rxb_rd_valid |-> s_rxb_rd_off[$clog2(
      KEEP_W
  )-1:0] == '0)
  else $error("omr_rxp_chk: read offset not beat-aligned");

  a_accept_after_sweep :
  assert property (@(posedge clk) disable iff (rst) s_accept_valid |-> acc_ready)
  else $error("omr_rxp_chk: accept write during the accept table's reset sweep (lost)");

  // Read data never outruns requests.
  int rd_out;
  always_ff @(posedge clk) begin
    if (rst) begin
      rd_out <= 0;
    end else begin
      rd_out <= rd_out + int'(s_rxb_rd_valid && s_rxb_rd_ready) - int'(m_rxb_rd_valid);
      if (rd_out + int'(s_rxb_rd_valid && s_rxb_rd_ready) - int'(m_rxb_rd_valid) < 0) begin
        $error("omr_rxp_chk: read data without a request");
      end
    end
  end

  // Frames dispatched and not yet freed; a free must name one of them.
  logic [NBLK-1:0] live;
  always_ff @(posedge clk) begin
    if (rst) begin
      live <= '0;
    end else begin
      logic [NBLK-1:0] l;
      l = live;
      if (s_rxb_free_valid) begin
        if (!l[s_rxb_free_handle])
          $error("omr_rxp_chk: DMA frees frame %0d not held", s_rxb_free_handle);
        l[s_rxb_free_handle] = 1'b0;
      end
      if (s_free_resp_valid) begin
        if (!l[s_free_resp_handle])
          $error("omr_rxp_chk: responder frees frame %0d not held", s_free_resp_handle);
        l[s_free_resp_handle] = 1'b0;
      end
      if (s_free_retx_valid) begin
        if (!l[s_free_retx_handle])
          $error("omr_rxp_chk: retransmission frees frame %0d not held", s_free_retx_handle);
        l[s_free_retx_handle] = 1'b0;
      end
      if (m_req_valid && m_req_ready) l[m_req_desc[`OMR_RPD_HANDLE+:RXH_W]] = 1'b1;
      if (m_ack_valid && m_ack_ready) l[m_ack_desc[`OMR_RPD_HANDLE+:RXH_W]] = 1'b1;
      if (m_raw_valid && m_raw_ready) l[m_raw_desc[`OMR_RPD_HANDLE+:RXH_W]] = 1'b1;
      live <= l;
    end
  end

  a_dispatch_fresh :
  assert property (@(posedge clk) disable iff (rst) m_req_valid && m_req_ready |->
      !live[m_req_desc[`OMR_RPD_HANDLE+:RXH_W]])
  else $error("omr_rxp_chk: request dispatched with a handle still held");

  // One register access at a time, answered within 64 cycles.
  logic reg_busy;
  int   reg_wait;
  always_ff @(posedge clk) begin
    if (rst) begin
      reg_busy <= 1'b0;
      reg_wait <= 0;
    end else begin
      if (s_reg_valid) begin
        reg_busy <= 1'b1;
        reg_wait <= 0;
      end else if (m_reg_ack) begin
        reg_busy <= 1'b0;
      end else if (reg_busy) begin
        reg_wait <= reg_wait + 1;
      end
    end
  end

  a_reg_one :
  assert property (@(posedge clk) disable iff (rst) s_reg_valid |-> !reg_busy || m_reg_ack)
  else $error("omr_rxp_chk: register access while one is outstanding");

  a_reg_answer :
  assert property (@(posedge clk) disable iff (rst) reg_wait < 64)
  else $error("omr_rxp_chk: register access not answered within 64 cycles");

  a_reg_ack_req :
  assert property (@(posedge clk) disable iff (rst) m_reg_ack |-> reg_busy)
  else $error("omr_rxp_chk: register answer without an access");

  a_mac_keep :
  assert property (@(posedge mac_clk) disable iff (mac_rst) s_axis_rx_tvalid |->
      (s_axis_rx_tlast ? (s_axis_rx_tkeep != '0 &&
                          (s_axis_rx_tkeep & (s_axis_rx_tkeep + 1'b1)) == '0) :
       s_axis_rx_tkeep == '1))
  else $error("omr_rxp_chk: MAC tkeep not full before the last beat or not contiguous on it");

  a_mac_user :
  assert property (@(posedge mac_clk) disable iff (mac_rst) s_axis_rx_tvalid && s_axis_rx_tuser
      |-> s_axis_rx_tlast)
  else $error("omr_rxp_chk: MAC tuser without tlast");

endmodule

bind omr_rxp omr_rxp_chk #(
    .DATA_W (DATA_W),
    .RXH_W  (RXH_W),
    .NUM_QP (NUM_QP),
    .NUM_RAW(NUM_RAW)
) u_omr_rxp_chk (
    .clk               (clk),
    .rst               (rst),
    .m_req_valid       (m_req_valid),
    .m_req_ready       (m_req_ready),
    .m_req_desc        (m_req_desc),
    .m_ack_valid       (m_ack_valid),
    .m_ack_ready       (m_ack_ready),
    .m_ack_desc        (m_ack_desc),
    .m_raw_valid       (m_raw_valid),
    .m_raw_ready       (m_raw_ready),
    .m_raw_desc        (m_raw_desc),
    .s_rxb_rd_valid    (s_rxb_rd_valid),
    .s_rxb_rd_ready    (s_rxb_rd_ready),
    .s_rxb_rd_handle   (s_rxb_rd_handle),
    .s_rxb_rd_off      (s_rxb_rd_off),
    .m_rxb_rd_valid    (m_rxb_rd_valid),
    .s_rxb_free_valid  (s_rxb_free_valid),
    .s_rxb_free_handle (s_rxb_free_handle),
    .s_free_resp_valid (s_free_resp_valid),
    .s_free_resp_handle(s_free_resp_handle),
    .s_free_retx_valid (s_free_retx_valid),
    .s_free_retx_handle(s_free_retx_handle),
    .s_accept_valid    (s_accept_valid),
    .acc_ready         (acc_ready),
    .s_reg_valid       (s_reg_valid),
    .m_reg_ack         (m_reg_ack),
    .mac_clk           (mac_clk),
    .mac_rst           (mac_rst),
    .s_axis_rx_tkeep   (s_axis_rx_tkeep),
    .s_axis_rx_tlast   (s_axis_rx_tlast),
    .s_axis_rx_tuser   (s_axis_rx_tuser),
    .s_axis_rx_tvalid  (s_axis_rx_tvalid)
);
