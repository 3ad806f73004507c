// omr_resp_chk: bound checker of omr_resp (responder) at its ports.
// Channel rules (valid held with a stable payload until ready) on every valid/ready channel,
// both directions; response channels only while a request is outstanding (RQ blocks, key-unit
// pieces, scatter completions; an RQ block with tag bit 7 clear answers the walk's one request,
// with bit 7 set the prefetch of that tag, and a prefetch tag is not reused before its
// answer); header descriptors of ACKs are ACKs without payload; CQE requests name a scatter
// sequence number already issued; the read-path outputs (rrd, rsphd)
// hold their payload until taken (their rules beyond that are in omr_resp_rrg_chk); failing
// scatter completions not yet reported on m_err stay within the four the DMA engine can leave
// unacknowledged, which with the four-entry report FIFO means no report is lost.
`include "omr_defs.vh"

module omr_resp_chk #(
    parameter int QID_W = 15,
    parameter int RXH_W = 8
) (
    input logic                  clk,
    input logic                  rst,
    input logic                  s_req_valid,
    input logic                  s_req_ready,
    input logic [`OMR_RPD_W-1:0] s_req_desc,
    input logic                  s_raw_valid,
    input logic                  s_raw_ready,
    input logic [`OMR_RPD_W-1:0] s_raw_desc,
    input logic                  s_rqflush_valid,
    input logic                  s_rqflush_ready,
    input logic [     QID_W-1:0] s_rqflush_qid,
    input logic                  m_ctx_req_valid,
    input logic                  m_ctx_req_ready,
    input logic [     QID_W-1:0] m_ctx_req_qid,
    input logic [           2:0] m_ctx_req_op,
    input logic [           7:0] m_ctx_req_tag,
    input logic [         127:0] m_ctx_req_wmask,
    input logic                  s_ctx_rsp_valid,
    input logic [           7:0] s_ctx_rsp_tag,
    input logic                  m_rreq_valid,
    input logic                  m_rreq_ready,
    input logic [     QID_W-1:0] m_rreq_qid,
    input logic [          15:0] m_rreq_idx,
    input logic [           7:0] m_rreq_tag,
    input logic                  s_rrsp_valid,
    input logic [           7:0] s_rrsp_tag,
    input logic                  m_rpl_valid,
    input logic                  m_rpl_ready,
    input logic [     QID_W-1:0] m_rpl_qid,
    input logic [          63:0] m_rpl_va,
    input logic [          31:0] m_rpl_key,
    input logic [          12:0] m_rpl_len,
    input logic [           1:0] m_rpl_acc,
    input logic                  s_rplr_valid,
    input logic                  s_rplr_last,
    input logic                  s_rplr_err,
    input logic                  m_scr_valid,
    input logic                  m_scr_ready,
    input logic [          47:0] m_scr_addr,
    input logic [          12:0] m_scr_len,
    input logic [     RXH_W-1:0] m_scr_handle,
    input logic [          12:0] m_scr_off,
    input logic                  m_scr_free,
    input logic [          15:0] s_scr_seq,
    input logic                  s_scr_cpl_valid,
    input logic                  s_scr_cpl_err,
    input logic                  m_free_valid,
    input logic                  m_free_ready,
    input logic [     RXH_W-1:0] m_free_handle,
    input logic                  m_ackhd_valid,
    input logic                  m_ackhd_ready,
    input logic [ `OMR_HD_W-1:0] m_ackhd_desc,
    input logic                  m_cqe_valid,
    input logic                  m_cqe_ready,
    input logic [`OMR_CQR_W-1:0] m_cqe_desc,
    input logic                  m_err_valid,
    input logic                  m_err_ready,
    input logic [     QID_W-1:0] m_err_qid,
    input logic [           7:0] m_err_code,
    input logic                  m_rrd_valid,
    input logic                  m_rrd_ready,
    input logic [          63:0] m_rrd_va,
    input logic [          12:0] m_rrd_len,
    input logic                  m_rsphd_valid,
    input logic                  m_rsphd_ready,
    input logic [ `OMR_HD_W-1:0] m_rsphd_desc,
    input logic                  pk_go,
    input logic                  ord_s_ready,
    input logic                  tl_dec,
    input logic                  ord_m_valid,
    input logic                  rel_push,
    input logic                  rel_s_ready
);

  // Requests whose responses are still due
  int           rreq_out;
  int           walk_out;  // the walk's block requests unanswered
  logic [127:0] pf_out;  // prefetch tags unanswered
  int           rpl_out;
  int           scr_out;
  int           cerr_held;
  logic [ 15:0] seq_next;
  logic         seq_seen;
  logic [ 15:0] cqe_dist;

  assign cqe_dist = seq_next - m_cqe_desc[`OMR_CQR_SEQ+:16];

  always_ff @(posedge clk) begin
    if (rst) begin
      rreq_out  <= 0;
      walk_out  <= 0;
      pf_out    <= '0;
      rpl_out   <= 0;
      scr_out   <= 0;
      cerr_held <= 0;
      seq_seen  <= 1'b0;
    end else begin
      rreq_out <= rreq_out + int'(m_rreq_valid && m_rreq_ready) - int'(s_rrsp_valid);
      walk_out <= walk_out + int'(m_rreq_valid && m_rreq_ready && !m_rreq_tag[7]) -
          int'(s_rrsp_valid && !s_rrsp_tag[7]);
      begin
        logic [127:0] n;
        n = pf_out;
        if (s_rrsp_valid && s_rrsp_tag[7]) n[s_rrsp_tag[6:0]] = 1'b0;
        if (m_rreq_valid && m_rreq_ready && m_rreq_tag[7]) n[m_rreq_tag[6:0]] = 1'b1;
        pf_out <= n;
      end
      rpl_out <= rpl_out + int'(m_rpl_valid && m_rpl_ready) - int'(s_rplr_valid && s_rplr_last);
      scr_out <= scr_out + int'(m_scr_valid && m_scr_ready) - int'(s_scr_cpl_valid);
      cerr_held <= cerr_held + int'(s_scr_cpl_valid && s_scr_cpl_err) -
          int'(m_err_valid && m_err_ready && m_err_code == `OMR_ERR_AXI_SCATTER);
      if (m_scr_valid && m_scr_ready) begin
        seq_next <= s_scr_seq + 16'd1;
        seq_seen <= 1'b1;
      end
    end
  end

  // Inbound channels
  omr_stream_chk #(
      .W  ($bits(s_req_desc)),
      .MSG("omr_resp_chk: s_req dropped or changed before ready")
  ) a_req_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(s_req_valid),
      .ready(s_req_ready),
      .data (s_req_desc)
  );

  omr_stream_chk #(
      .W  ($bits(s_raw_desc)),
      .MSG("omr_resp_chk: s_raw dropped or changed before ready")
  ) a_raw_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(s_raw_valid),
      .ready(s_raw_ready),
      .data (s_raw_desc)
  );

  omr_stream_chk #(
      .W  ($bits(s_rqflush_qid)),
      .MSG("omr_resp_chk: s_rqflush dropped or changed before ready")
  ) a_rqflush_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(s_rqflush_valid),
      .ready(s_rqflush_ready),
      .data (s_rqflush_qid)
  );

  // Outbound channels
  omr_stream_chk #(
      .W  ($bits({m_ctx_req_qid, m_ctx_req_op, m_ctx_req_tag, m_ctx_req_wmask})),
      .MSG("omr_resp_chk: context request dropped or changed before ready")
  ) a_ctx_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_ctx_req_valid),
      .ready(m_ctx_req_ready),
      .data ({m_ctx_req_qid, m_ctx_req_op, m_ctx_req_tag, m_ctx_req_wmask})
  );

  a_ctx_op :
  assert property (@(posedge clk) disable iff (rst) m_ctx_req_valid |->
      (m_ctx_req_op == `OMR_CTX_OP_READ && m_ctx_req_wmask == '0 && !m_ctx_req_tag[7]) ||
      (m_ctx_req_op == `OMR_CTX_OP_WRITE && m_ctx_req_tag[7] && m_ctx_req_wmask != '0 &&
       m_ctx_req_wmask[99:0] == '0 && m_ctx_req_wmask[125:124] == '0))
  else $error("omr_resp_chk: context request outside READ or a responder-group WRITE");

  omr_stream_chk #(
      .W  ($bits({m_rreq_qid, m_rreq_idx, m_rreq_tag})),
      .MSG("omr_resp_chk: RQ block request dropped or changed before ready")
  ) a_rreq_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_rreq_valid),
      .ready(m_rreq_ready),
      .data ({m_rreq_qid, m_rreq_idx, m_rreq_tag})
  );

  omr_stream_chk #(
      .W  ($bits({m_rpl_qid, m_rpl_va, m_rpl_key, m_rpl_len, m_rpl_acc})),
      .MSG("omr_resp_chk: placement request dropped or changed before ready")
  ) a_rpl_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_rpl_valid),
      .ready(m_rpl_ready),
      .data ({m_rpl_qid, m_rpl_va, m_rpl_key, m_rpl_len, m_rpl_acc})
  );

  a_rpl_len :
  assert property (@(posedge clk) disable iff (rst)
      m_rpl_valid |-> m_rpl_len != 0 && m_rpl_len <= 13'd4096)
  else $error("omr_resp_chk: placement request of %0d bytes", m_rpl_len);

  omr_stream_chk #(
      .W  ($bits({m_scr_addr, m_scr_len, m_scr_handle, m_scr_off, m_scr_free})),
      .MSG("omr_resp_chk: scatter request dropped or changed before ready")
  ) a_scr_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_scr_valid),
      .ready(m_scr_ready),
      .data ({m_scr_addr, m_scr_len, m_scr_handle, m_scr_off, m_scr_free})
  );

  a_scr_zero_free :
  assert property (@(posedge clk) disable iff (rst)
      m_scr_valid && m_scr_len == 0 |-> m_scr_addr == '0)
  else $error("omr_resp_chk: zero-length scatter with an address");

  omr_stream_chk #(
      .W  ($bits(m_free_handle)),
      .MSG("omr_resp_chk: frame release dropped or changed before ready")
  ) a_free_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_free_valid),
      .ready(m_free_ready),
      .data (m_free_handle)
  );

  omr_stream_chk #(
      .W  ($bits(m_ackhd_desc)),
      .MSG("omr_resp_chk: ACK descriptor dropped or changed before ready")
  ) a_ack_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_ackhd_valid),
      .ready(m_ackhd_ready),
      .data (m_ackhd_desc)
  );

  a_ack_form :
  assert property (@(posedge clk) disable iff (rst) m_ackhd_valid |->
      m_ackhd_desc[8*`OMR_TH_OPCODE+:8] == `OMR_OPC_ACK &&
      m_ackhd_desc[`OMR_HD_PAYLEN+:13] == 0 && !m_ackhd_desc[`OMR_HD_RAW])
  else $error("omr_resp_chk: ACK descriptor is not a header-only ACK");

  omr_stream_chk #(
      .W  ($bits(m_cqe_desc)),
      .MSG("omr_resp_chk: CQE request dropped or changed before ready")
  ) a_cqe_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_cqe_valid),
      .ready(m_cqe_ready),
      .data (m_cqe_desc)
  );

  // A receive CQE waits for a scatter that was issued: its SEQ is before the next number.
  a_cqe_seq :
  assert property (@(posedge clk) disable iff (rst)
      m_cqe_valid && m_cqe_desc[`OMR_CQR_SEQ_VALID] |-> seq_seen && cqe_dist != 16'd0 &&
      !cqe_dist[15])
  else $error("omr_resp_chk: CQE request with a scatter number not yet issued");

  omr_stream_chk #(
      .W  ($bits({m_err_qid, m_err_code})),
      .MSG("omr_resp_chk: error report dropped or changed before ready")
  ) a_err_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_err_valid),
      .ready(m_err_ready),
      .data ({m_err_qid, m_err_code})
  );

  a_err_code :
  assert property (@(posedge clk) disable iff (rst) m_err_valid |-> m_err_code != `OMR_ERR_NONE)
  else $error("omr_resp_chk: error report without a code");

  a_rsp_tag :
  assert property (@(posedge clk) disable iff (rst)
      s_ctx_rsp_valid && !s_ctx_rsp_tag[7] |-> s_ctx_rsp_tag < 8'd16)
  else $error("omr_resp_chk: context response with tag %0d never issued", s_ctx_rsp_tag);

  // Responses only for requests outstanding
  a_rrsp_due :
  assert property (@(posedge clk) disable iff (rst) s_rrsp_valid |-> rreq_out > 0)
  else $error("omr_resp_chk: RQ block returned without a request");

  a_rrsp_walk :
  assert property (@(posedge clk) disable iff (rst) s_rrsp_valid && !s_rrsp_tag[7] |-> walk_out == 1)
  else $error("omr_resp_chk: walk RQ block returned without its request");

  a_rreq_walk_one :
  assert property (@(posedge clk) disable iff (rst) walk_out <= 1)
  else $error("omr_resp_chk: two walk RQ block requests outstanding");

  a_rrsp_pf :
  assert property (@(posedge clk) disable iff (rst)
      s_rrsp_valid && s_rrsp_tag[7] |-> pf_out[s_rrsp_tag[6:0]])
  else $error("omr_resp_chk: prefetched RQ block with tag %0d never requested", s_rrsp_tag);

  a_rreq_pf_tag :
  assert property (@(posedge clk) disable iff (rst)
      m_rreq_valid && m_rreq_ready && m_rreq_tag[7] |-> !pf_out[m_rreq_tag[6:0]])
  else $error("omr_resp_chk: prefetch tag %0d reused before its block returned", m_rreq_tag);

  a_rplr_due :
  assert property (@(posedge clk) disable iff (rst) s_rplr_valid |-> rpl_out > 0)
  else $error("omr_resp_chk: placement piece without a request");

  a_rplr_err_last :
  assert property (@(posedge clk) disable iff (rst) s_rplr_valid && s_rplr_err |-> s_rplr_last)
  else $error("omr_resp_chk: refused placement piece is not its request's last");

  a_cpl_due :
  assert property (@(posedge clk) disable iff (rst) s_scr_cpl_valid |-> scr_out > 0)
  else $error("omr_resp_chk: scatter completion without a scatter");

  a_scr_bound :
  assert property (@(posedge clk) disable iff (rst) scr_out <= 256)
  else $error("omr_resp_chk: more than 256 scatters outstanding (tags would alias)");

  // The report FIFO holds four; a report in the tail's output register or on its way from
  // the completion to the FIFO is among the four counted here.
  a_cerr_bound :
  assert property (@(posedge clk) disable iff (rst) cerr_held <= 4)
  else
    $error("omr_resp_chk: %0d scatter errors unreported, above the report FIFO's four", cerr_held);

  a_cerr_count :
  assert property (@(posedge clk) disable iff (rst) cerr_held >= 0)
  else $error("omr_resp_chk: scatter error reported without a failing completion");

  omr_stream_chk #(
      .W  ($bits({m_rrd_va, m_rrd_len})),
      .MSG("omr_resp_chk: rrd request dropped or changed before ready")
  ) a_rrd_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_rrd_valid),
      .ready(m_rrd_ready),
      .data ({m_rrd_va, m_rrd_len})
  );

  // Read-after-Write release: one order bit per packet from classify to the tail.
  a_rd_ord_room :
  assert property (@(posedge clk) disable iff (rst) pk_go |-> ord_s_ready)
  else $error("omr_resp_chk: Read order FIFO full (more packets in the unit than its depth)");

  a_rd_ord_pair :
  assert property (@(posedge clk) disable iff (rst) tl_dec |-> ord_m_valid)
  else $error("omr_resp_chk: a packet retired at the tail that did not leave classify");

  a_rd_rel_room :
  assert property (@(posedge clk) disable iff (rst) rel_push |-> rel_s_ready)
  else $error("omr_resp_chk: Read release FIFO full");

  omr_stream_chk #(
      .W  ($bits(m_rsphd_desc)),
      .MSG("omr_resp_chk: rsphd descriptor dropped or changed before ready")
  ) a_rsphd_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_rsphd_valid),
      .ready(m_rsphd_ready),
      .data (m_rsphd_desc)
  );

  // Port tallies, printed every 16,384 cycles with packets taken (for the reports, not checks):
  // packet descriptors taken and cycles offered but not taken; cycles each output waited for
  // its ready (context port, RQ block, placement, scatter, ACK header, CQE); RQ block
  // requests taken, their mean and largest cycles from taken to answered.
  longint unsigned p_cyc, p_req, p_reqw, p_ctxw, p_rqw, p_rplw, p_scrw, p_ackw, p_cqew;
  longint unsigned p_rq_n, p_rq_sum, p_rq_max, p_walk_t;
  longint unsigned p_pf_t[128];
  always_ff @(posedge clk) begin
    if (rst) begin
      p_cyc    <= 0;
      p_req    <= 0;
      p_reqw   <= 0;
      p_ctxw   <= 0;
      p_rqw    <= 0;
      p_rplw   <= 0;
      p_scrw   <= 0;
      p_ackw   <= 0;
      p_cqew   <= 0;
      p_rq_n   <= 0;
      p_rq_sum <= 0;
      p_rq_max <= 0;
    end else begin
      p_cyc <= p_cyc + 1;
      if (m_rreq_valid && m_rreq_ready) begin
        if (m_rreq_tag[7]) p_pf_t[m_rreq_tag[6:0]] <= p_cyc;
        else p_walk_t <= p_cyc;
      end
      if (s_rrsp_valid) begin
        longint unsigned d;
        d = p_cyc - (s_rrsp_tag[7] ? p_pf_t[s_rrsp_tag[6:0]] : p_walk_t);
        p_rq_n   <= p_rq_n + 1;
        p_rq_sum <= p_rq_sum + d;
        if (d > p_rq_max) p_rq_max <= d;
      end
      if (s_req_valid && s_req_ready) p_req <= p_req + 1;
      if (s_req_valid && !s_req_ready) p_reqw <= p_reqw + 1;
      if (m_ctx_req_valid && !m_ctx_req_ready) p_ctxw <= p_ctxw + 1;
      if (m_rreq_valid && !m_rreq_ready) p_rqw <= p_rqw + 1;
      if (m_rpl_valid && !m_rpl_ready) p_rplw <= p_rplw + 1;
      if (m_scr_valid && !m_scr_ready) p_scrw <= p_scrw + 1;
      if (m_ackhd_valid && !m_ackhd_ready) p_ackw <= p_ackw + 1;
      if (m_cqe_valid && !m_cqe_ready) p_cqew <= p_cqew + 1;
      if (p_cyc[13:0] == 14'h3fff && p_req != 0) begin
        $display(
            "omr_resp_chk %m: cycle %0d: descriptors %0d (offered, not taken %0d); waits: ctx %0d rq block %0d rpl %0d scatter %0d ackhd %0d cqe %0d; RQ blocks %0d, %0.1f cycles mean, %0d max",
            p_cyc, p_req, p_reqw, p_ctxw, p_rqw, p_rplw, p_scrw, p_ackw, p_cqew, p_rq_n,
            (p_rq_n != 0) ? real'(p_rq_sum) / real'(p_rq_n) : 0.0, p_rq_max);
        p_rq_n   <= 0;
        p_rq_sum <= 0;
        p_rq_max <= 0;
        p_req    <= 0;
        p_reqw   <= 0;
        p_ctxw   <= 0;
        p_rqw    <= 0;
        p_rplw   <= 0;
        p_scrw   <= 0;
        p_ackw   <= 0;
        p_cqew   <= 0;
      end
    end
  end

endmodule

bind omr_resp omr_resp_chk #(
    .QID_W(QID_W),
    .RXH_W(RXH_W)
) u_omr_resp_chk (
    .clk            (clk),
    .rst            (rst),
    .s_req_valid    (s_req_valid),
    .s_req_ready    (s_req_ready),
    .s_req_desc     (s_req_desc),
    .s_raw_valid    (s_raw_valid),
    .s_raw_ready    (s_raw_ready),
    .s_raw_desc     (s_raw_desc),
    .s_rqflush_valid(s_rqflush_valid),
    .s_rqflush_ready(s_rqflush_ready),
    .s_rqflush_qid  (s_rqflush_qid),
    .m_ctx_req_valid(m_ctx_req_valid),
    .m_ctx_req_ready(m_ctx_req_ready),
    .m_ctx_req_qid  (m_ctx_req_qid),
    .m_ctx_req_op   (m_ctx_req_op),
    .m_ctx_req_tag  (m_ctx_req_tag),
    .m_ctx_req_wmask(m_ctx_req_wmask),
    .s_ctx_rsp_valid(s_ctx_rsp_valid),
    .s_ctx_rsp_tag  (s_ctx_rsp_tag),
    .m_rreq_valid   (m_rreq_valid),
    .m_rreq_ready   (m_rreq_ready),
    .m_rreq_qid     (m_rreq_qid),
    .m_rreq_idx     (m_rreq_idx),
    .m_rreq_tag     (m_rreq_tag),
    .s_rrsp_valid   (s_rrsp_valid),
    .s_rrsp_tag     (s_rrsp_tag),
    .m_rpl_valid    (m_rpl_valid),
    .m_rpl_ready    (m_rpl_ready),
    .m_rpl_qid      (m_rpl_qid),
    .m_rpl_va       (m_rpl_va),
    .m_rpl_key      (m_rpl_key),
    .m_rpl_len      (m_rpl_len),
    .m_rpl_acc      (m_rpl_acc),
    .s_rplr_valid   (s_rplr_valid),
    .s_rplr_last    (s_rplr_last),
    .s_rplr_err     (s_rplr_err),
    .m_scr_valid    (m_scr_valid),
    .m_scr_ready    (m_scr_ready),
    .m_scr_addr     (m_scr_addr),
    .m_scr_len      (m_scr_len),
    .m_scr_handle   (m_scr_handle),
    .m_scr_off      (m_scr_off),
    .m_scr_free     (m_scr_free),
    .s_scr_seq      (s_scr_seq),
    .s_scr_cpl_valid(s_scr_cpl_valid),
    .s_scr_cpl_err  (s_scr_cpl_err),
    .m_free_valid   (m_free_valid),
    .m_free_ready   (m_free_ready),
    .m_free_handle  (m_free_handle),
    .m_ackhd_valid  (m_ackhd_valid),
    .m_ackhd_ready  (m_ackhd_ready),
    .m_ackhd_desc   (m_ackhd_desc),
    .m_cqe_valid    (m_cqe_valid),
    .m_cqe_ready    (m_cqe_ready),
    .m_cqe_desc     (m_cqe_desc),
    .m_err_valid    (m_err_valid),
    .m_err_ready    (m_err_ready),
    .m_err_qid      (m_err_qid),
    .m_err_code     (m_err_code),
    .m_rrd_valid    (m_rrd_valid),
    .m_rrd_ready    (m_rrd_ready),
    .m_rrd_va       (m_rrd_va),
    .m_rrd_len      (m_rrd_len),
    .m_rsphd_valid  (m_rsphd_valid),
    .m_rsphd_ready  (m_rsphd_ready),
    .m_rsphd_desc   (m_rsphd_desc),
    .pk_go          (pk_valid && pk_ready),
    .ord_s_ready    (ord_s_ready),
    .tl_dec         (tl_dec),
    .ord_m_valid    (ord_m_valid),
    .rel_push       (tl_dec && ord_m_data),
    .rel_s_ready    (rel_s_ready)
);
