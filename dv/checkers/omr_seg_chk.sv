// omr_seg_chk: bound checker of omr_seg (the segmenter's ports).
// Channel rules on every valid/ready channel (valid held with a stable payload until ready),
// dispatch and report accounting (a queue is never dispatched twice at once; at most one
// service per slot), descriptor requests in flight within the limit, header descriptors paired
// with the gather pieces of their packets, and the TX buffer credits (segmenter chapter, Checks
// before every packet, resources): every piece of a packet carries the packet's blocks,
// ceil((82 + payload) / 64) with the payload the sum of its pieces, or 0 for a packet without
// payload; a packet without payload takes its blocks only while the key unit allows it, one take
// per such header.
`include "omr_defs.vh"
module omr_seg_chk #(
    parameter int QID_W = 15
) (
    input logic             clk,
    input logic             rst,
    input logic             s_dsp_valid,
    input logic             s_dsp_ready,
    input logic [QID_W-1:0] s_dsp_qid,
    input logic [     15:0] s_dsp_pi,
    input logic             m_rpt_valid,
    input logic             m_rpt_ready,
    input logic [QID_W-1:0] m_rpt_qid,
    input logic [     15:0] m_rpt_ci,
    input logic [      2:0] m_rpt_reason,
    input logic             m_ctx_req_valid,
    input logic             m_ctx_req_ready,
    input logic [QID_W-1:0] m_ctx_req_qid,
    input logic [      2:0] m_ctx_req_op,
    input logic [      7:0] m_ctx_req_tag,
    input logic [   1023:0] m_ctx_req_wdata,
    input logic [    127:0] m_ctx_req_wmask,
    input logic             m_dreq_valid,
    input logic             m_dreq_ready,
    input logic [QID_W-1:0] m_dreq_qid,
    input logic [     15:0] m_dreq_idx,
    input logic [      7:0] m_dreq_tag,
    input logic             s_drsp_valid,
    input logic             m_gat_valid,
    input logic             m_gat_ready,
    input logic [QID_W-1:0] m_gat_qid,
    input logic [     63:0] m_gat_va,
    input logic [     12:0] m_gat_len,
    input logic             m_gat_first,
    input logic             m_gat_last,
    input logic             m_reqhd_valid,
    input logic             m_reqhd_ready,
    input logic [    407:0] m_reqhd_data,
    input logic             m_wrec_valid,
    input logic             m_wrec_ready,
    input logic [QID_W-1:0] m_wrec_qid,
    input logic [     23:0] m_wrec_first_psn,
    input logic [     23:0] m_wrec_last_psn,
    input logic             s_rwd_valid,
    input logic             s_rwd_ready,
    input logic [QID_W-1:0] s_rwd_qid,
    input logic             m_cqe_valid,
    input logic             m_cqe_ready,
    input logic [    239:0] m_cqe_data,
    input logic             m_err_valid,
    input logic             m_err_ready,
    input logic [QID_W-1:0] m_err_qid,
    input logic [      7:0] m_gat_cr,
    input logic             s_hocr_room,
    input logic             m_hocr_take
);

  localparam int NSLOT = 8;
  localparam int DREQ_MAX = 16;
  localparam logic [2:0] WRITE = 3'd1;

  logic [2**QID_W-1:0] in_svc;
  int                  n_svc;
  int                  n_dreq;
  int                  hd_minus_pkt;
  logic                dsp_fire;
  logic                rpt_fire;

  assign dsp_fire = s_dsp_valid && s_dsp_ready;
  assign rpt_fire = m_rpt_valid && m_rpt_ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int i = 0; i < 2 ** QID_W; i++) begin
        in_svc[i] <= 1'b0;
      end
      n_svc        <= 0;
      n_dreq       <= 0;
      hd_minus_pkt <= 0;
    end else begin
      if (rpt_fire) begin
        in_svc[m_rpt_qid] <= 1'b0;
      end
      if (dsp_fire) begin
        in_svc[s_dsp_qid] <= 1'b1;
      end
      n_svc <= n_svc + int'(dsp_fire) - int'(rpt_fire);
      n_dreq <= n_dreq + int'(m_dreq_valid && m_dreq_ready) - int'(s_drsp_valid);
      hd_minus_pkt <= hd_minus_pkt + int'(m_reqhd_valid && m_reqhd_ready) -
          int'(m_gat_valid && m_gat_ready && m_gat_last);
    end
  end

  // Channel rules on the outputs.
  omr_stream_chk #(
      .W  ($bits({m_rpt_qid, m_rpt_ci, m_rpt_reason})),
      .MSG("omr_seg_chk: report dropped or changed before ready")
  ) a_rpt_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_rpt_valid),
      .ready(m_rpt_ready),
      .data ({m_rpt_qid, m_rpt_ci, m_rpt_reason})
  );

  omr_stream_chk #(
      .W  ($bits({m_ctx_req_qid, m_ctx_req_op, m_ctx_req_tag, m_ctx_req_wdata, m_ctx_req_wmask})),
      .MSG("omr_seg_chk: context request dropped or changed before ready")
  ) a_ctx_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_ctx_req_valid),
      .ready(m_ctx_req_ready),
      .data ({m_ctx_req_qid, m_ctx_req_op, m_ctx_req_tag, m_ctx_req_wdata, m_ctx_req_wmask})
  );

  omr_stream_chk #(
      .W  ($bits({m_dreq_qid, m_dreq_idx, m_dreq_tag})),
      .MSG("omr_seg_chk: descriptor request dropped or changed before ready")
  ) a_dreq_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_dreq_valid),
      .ready(m_dreq_ready),
      .data ({m_dreq_qid, m_dreq_idx, m_dreq_tag})
  );

  omr_stream_chk #(
      .W  ($bits({m_gat_qid, m_gat_va, m_gat_len, m_gat_first, m_gat_last})),
      .MSG("omr_seg_chk: gather piece dropped or changed before ready")
  ) a_gat_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_gat_valid),
      .ready(m_gat_ready),
      .data ({m_gat_qid, m_gat_va, m_gat_len, m_gat_first, m_gat_last})
  );

  omr_stream_chk #(
      .W  ($bits(m_reqhd_data)),
      .MSG("omr_seg_chk: header descriptor dropped or changed before ready")
  ) a_hd_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_reqhd_valid),
      .ready(m_reqhd_ready),
      .data (m_reqhd_data)
  );

  omr_stream_chk #(
      .W  ($bits({m_wrec_qid, m_wrec_first_psn, m_wrec_last_psn})),
      .MSG("omr_seg_chk: window record dropped or changed before ready")
  ) a_wrec_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_wrec_valid),
      .ready(m_wrec_ready),
      .data ({m_wrec_qid, m_wrec_first_psn, m_wrec_last_psn})
  );

  omr_stream_chk #(
      .W  ($bits(m_cqe_data)),
      .MSG("omr_seg_chk: CQE request dropped or changed before ready")
  ) a_cqe_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_cqe_valid),
      .ready(m_cqe_ready),
      .data (m_cqe_data)
  );

  omr_stream_chk #(
      .W  ($bits(m_err_qid)),
      .MSG("omr_seg_chk: error report dropped or changed before ready")
  ) a_err_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_err_valid),
      .ready(m_err_ready),
      .data (m_err_qid)
  );

  // Channel rules the senders of the inputs keep.
  omr_stream_chk #(
      .W  ($bits({s_dsp_qid, s_dsp_pi})),
      .MSG("omr_seg_chk: dispatch dropped or changed before ready (scheduler side)")
  ) a_dsp_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(s_dsp_valid),
      .ready(s_dsp_ready),
      .data ({s_dsp_qid, s_dsp_pi})
  );

  omr_stream_chk #(
      .W  ($bits(s_rwd_qid)),
      .MSG("omr_seg_chk: rewind dropped or changed before ready (sender side)")
  ) a_rwd_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(s_rwd_valid),
      .ready(s_rwd_ready),
      .data (s_rwd_qid)
  );

  // Services: one per queue at a time, at most one per slot, a report only for a service.
  a_dsp_twice :
  assert property (@(posedge clk) disable iff (rst) dsp_fire |-> !in_svc[s_dsp_qid])
  else $error("omr_seg_chk: queue %0d dispatched while in service", s_dsp_qid);

  a_rpt_svc :
  assert property (@(posedge clk) disable iff (rst) rpt_fire |-> in_svc[m_rpt_qid])
  else $error("omr_seg_chk: report for queue %0d that is not in service", m_rpt_qid);

  a_svc_max :
  assert property (@(posedge clk) disable iff (rst) n_svc >= 0 && n_svc <= NSLOT)
  else $error("omr_seg_chk: %0d services outstanding", n_svc);

  // Descriptor requests in flight within the descriptor cache's pending capacity.
  a_dreq_max :
  assert property (@(posedge clk) disable iff (rst) n_dreq >= 0 && n_dreq <= DREQ_MAX)
  else $error("omr_seg_chk: %0d descriptor requests in flight", n_dreq);

  // Credits of a packet without payload: taken only while the key unit's counter allows it,
  // and once per header without payload (the header queue holds two).
  int                 ho_minus_hd;
  logic               pk_open;
  logic        [ 7:0] pk_cr;
  int unsigned        pk_len;
  wire                gat_fire = m_gat_valid && m_gat_ready;
  wire                hd_fire = m_reqhd_valid && m_reqhd_ready;
  wire                hd_nopay = (m_reqhd_data[`OMR_HD_PAYLEN+:`OMR_FLEN_W] == '0);
  // The packet's payload with this piece, and the blocks its frame takes.
  wire         [31:0] pk_sum = (m_gat_first ? 0 : pk_len) + 32'(m_gat_len);
  wire         [31:0] pk_blk = (pk_sum + 32'd82 + 32'd63) / 32'd64;

  always_ff @(posedge clk) begin
    if (rst) begin
      ho_minus_hd <= 0;
      pk_open     <= 1'b0;
      pk_cr       <= '0;
      pk_len      <= 0;
    end else begin
      ho_minus_hd <= ho_minus_hd + int'(m_hocr_take) - int'(hd_fire && hd_nopay);
      if (gat_fire) begin
        pk_open <= !m_gat_last;
        pk_len  <= pk_sum;
        if (m_gat_first) pk_cr <= m_gat_cr;
      end
    end
  end

  a_ho_room :
  assert property (@(posedge clk) disable iff (rst) m_hocr_take |-> s_hocr_room)
  else $error("omr_seg_chk: a frame without payload took credits the key unit did not allow");

  a_ho_count :
  assert property (@(posedge clk) disable iff (rst) ho_minus_hd >= 0 && ho_minus_hd <= 2)
  else $error("omr_seg_chk: %0d credit takes ahead of headers without payload", ho_minus_hd);

  a_gat_cr_same :
  assert property (@(posedge clk) disable iff (rst) gat_fire && !m_gat_first |-> m_gat_cr == pk_cr)
  else $error("omr_seg_chk: piece carries %0d blocks, its packet %0d", m_gat_cr, pk_cr);

  a_gat_cr_amount :
  assert property (@(posedge clk) disable iff (rst)
      gat_fire && m_gat_last |->
      32'(m_gat_cr) == ((pk_sum == 0) ? 32'd0 : pk_blk))
  else
    $error(
        "omr_seg_chk: packet of %0d payload bytes carries %0d blocks, expected %0d",
        pk_sum,
        m_gat_cr,
        (pk_sum == 0) ? 0 : pk_blk
    );

  a_gat_first :
  assert property (@(posedge clk) disable iff (rst) gat_fire |-> m_gat_first == !pk_open)
  else $error("omr_seg_chk: gather pieces of a packet not consecutive");

  // Headers and packets pair by order: a packet's pieces follow its header, so the headers
  // accepted minus the packets ended stays within the two FIFOs' depths.
  a_pairing :
  assert property (@(posedge clk) disable iff (rst) hd_minus_pkt >= -6 && hd_minus_pkt <= 6)
  else $error("omr_seg_chk: %0d headers ahead of packets", hd_minus_pkt);

  // A write request carries a mask inside the requester TX group only.
  a_wmask :
  assert property (@(posedge clk) disable iff (rst)
      m_ctx_req_valid && m_ctx_req_op == WRITE |->
      (m_ctx_req_wmask & ~(128'(((1 << 28) - 1)) << 56)) == '0)
  else $error("omr_seg_chk: write outside the requester TX group");

  // A zero-length piece is the whole packet.
  a_zero_piece :
  assert property (@(posedge clk) disable iff (rst)
      m_gat_valid && m_gat_len == 0 |-> m_gat_first && m_gat_last)
  else $error("omr_seg_chk: zero-length piece inside a packet");

endmodule

bind omr_seg omr_seg_chk #(
    .QID_W(QID_W)
) u_omr_seg_chk (
    .clk             (clk),
    .rst             (rst),
    .s_dsp_valid     (s_dsp_valid),
    .s_dsp_ready     (s_dsp_ready),
    .s_dsp_qid       (s_dsp_qid),
    .s_dsp_pi        (s_dsp_pi),
    .m_rpt_valid     (m_rpt_valid),
    .m_rpt_ready     (m_rpt_ready),
    .m_rpt_qid       (m_rpt_qid),
    .m_rpt_ci        (m_rpt_ci),
    .m_rpt_reason    (m_rpt_reason),
    .m_ctx_req_valid (m_ctx_req_valid),
    .m_ctx_req_ready (m_ctx_req_ready),
    .m_ctx_req_qid   (m_ctx_req_qid),
    .m_ctx_req_op    (m_ctx_req_op),
    .m_ctx_req_tag   (m_ctx_req_tag),
    .m_ctx_req_wdata (m_ctx_req_wdata),
    .m_ctx_req_wmask (m_ctx_req_wmask),
    .m_dreq_valid    (m_dreq_valid),
    .m_dreq_ready    (m_dreq_ready),
    .m_dreq_qid      (m_dreq_qid),
    .m_dreq_idx      (m_dreq_idx),
    .m_dreq_tag      (m_dreq_tag),
    .s_drsp_valid    (s_drsp_valid),
    .m_gat_valid     (m_gat_valid),
    .m_gat_ready     (m_gat_ready),
    .m_gat_qid       (m_gat_qid),
    .m_gat_va        (m_gat_va),
    .m_gat_len       (m_gat_len),
    .m_gat_first     (m_gat_first),
    .m_gat_last      (m_gat_last),
    .m_reqhd_valid   (m_reqhd_valid),
    .m_reqhd_ready   (m_reqhd_ready),
    .m_reqhd_data    (m_reqhd_data),
    .m_wrec_valid    (m_wrec_valid),
    .m_wrec_ready    (m_wrec_ready),
    .m_wrec_qid      (m_wrec_qid),
    .m_wrec_first_psn(m_wrec_first_psn),
    .m_wrec_last_psn (m_wrec_last_psn),
    .s_rwd_valid     (s_rwd_valid),
    .s_rwd_ready     (s_rwd_ready),
    .s_rwd_qid       (s_rwd_qid),
    .m_cqe_valid     (m_cqe_valid),
    .m_cqe_ready     (m_cqe_ready),
    .m_cqe_data      (m_cqe_data),
    .m_err_valid     (m_err_valid),
    .m_err_ready     (m_err_ready),
    .m_err_qid       (m_err_qid),
    .m_gat_cr        (m_gat_cr),
    .s_hocr_room     (s_hocr_room),
    .m_hocr_take     (m_hocr_take)
);
