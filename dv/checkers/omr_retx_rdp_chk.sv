// omr_retx_rdp_chk: bound checker of omr_retx_rdp (read-response placement).
// Channel rules on the job, key request, scatter and error channels; piece credits: the
// reservations and the piece FIFO never exceed its depth and a piece arrives only against a
// reservation; at most two pieces per key request; a completion only for an issued scatter;
// the report FIFO has room for every new failure; each job frees its frame exactly once (one
// scatter with free per job, in job order, counted by the checker); a refused piece or a
// direct scatter writes nothing; a Read end and a job's end are signalled only in the cycle
// after the completion of the scatter that carried them; the completion stage's write of the
// failure records is never refused and none is made before the records' reset sweep ends.
module omr_retx_rdp_chk #(
    parameter int QID_W = 15,
    parameter int RXH_W = 8
) (
    input logic             clk,
    input logic             rst,
    input logic             s_job_valid,
    input logic             s_job_ready,
    input logic [QID_W-1:0] s_job_qid,
    input logic [RXH_W-1:0] s_job_handle,
    input logic [     12:0] s_job_plen,
    input logic             s_job_end,
    input logic             m_rtx_valid,
    input logic             m_rtx_ready,
    input logic [     63:0] m_rtx_va,
    input logic [     12:0] m_rtx_len,
    input logic             s_rtxr_valid,
    input logic             s_rtxr_last,
    input logic             m_sct_valid,
    input logic             m_sct_ready,
    input logic [     47:0] m_sct_addr,
    input logic [     12:0] m_sct_len,
    input logic [RXH_W-1:0] m_sct_handle,
    input logic             m_sct_free,
    input logic             s_sct_cpl_valid,
    input logic             m_err_valid,
    input logic             m_err_ready,
    input logic [QID_W-1:0] m_err_qid,
    input logic [      7:0] m_err_code,
    input logic [      3:0] rsv_reg,
    input logic [      3:0] pcs_count,
    input logic             fl_new,
    input logic             rpt_s_ready,
    input logic             sc_end_reg,
    input logic             sc_free_reg,
    input logic             end_done,
    input logic             job_done,
    input logic             fr_wr,
    input logic             fr_wr_ready,
    input logic             fr_init
);

  omr_stream_chk #(
      .W  ($bits({s_job_qid, s_job_handle, s_job_plen, s_job_end})),
      .MSG("omr_retx_rdp_chk: job dropped or changed before ready")
  ) a_job_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(s_job_valid),
      .ready(s_job_ready),
      .data ({s_job_qid, s_job_handle, s_job_plen, s_job_end})
  );

  omr_stream_chk #(
      .W  ($bits({m_rtx_va, m_rtx_len})),
      .MSG("omr_retx_rdp_chk: key request dropped or changed before ready")
  ) a_rtx_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_rtx_valid),
      .ready(m_rtx_ready),
      .data ({m_rtx_va, m_rtx_len})
  );

  omr_stream_chk #(
      .W  ($bits({m_sct_addr, m_sct_len, m_sct_handle, m_sct_free})),
      .MSG("omr_retx_rdp_chk: scatter dropped or changed before ready")
  ) a_sct_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_sct_valid),
      .ready(m_sct_ready),
      .data ({m_sct_addr, m_sct_len, m_sct_handle, m_sct_free})
  );

  omr_stream_chk #(
      .W  ($bits({m_err_qid, m_err_code})),
      .MSG("omr_retx_rdp_chk: error report dropped or changed before ready")
  ) a_err_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_err_valid),
      .ready(m_err_ready),
      .data ({m_err_qid, m_err_code})
  );

  // Piece credits
  a_credit :
  assert property (@(posedge clk) disable iff (rst) 5'(rsv_reg) + 5'(pcs_count) <= 5'd8)
  else $error("omr_retx_rdp_chk: piece reservations and entries exceed the piece FIFO");

  a_piece_rsv :
  assert property (@(posedge clk) disable iff (rst) s_rtxr_valid |-> rsv_reg != 4'd0)
  else $error("omr_retx_rdp_chk: key piece without a reservation");

  // Pieces per request (the checker's own count)
  int req_open;
  int pcs_in_req;
  always_ff @(posedge clk) begin
    if (rst) begin
      req_open   <= 0;
      pcs_in_req <= 0;
    end else begin
      req_open <= req_open + int'(m_rtx_valid && m_rtx_ready) - int'(s_rtxr_valid && s_rtxr_last);
      if (s_rtxr_valid) begin
        pcs_in_req <= s_rtxr_last ? 0 : pcs_in_req + 1;
      end
    end
  end

  a_piece_req :
  assert property (@(posedge clk) disable iff (rst) s_rtxr_valid |-> req_open > 0)
  else $error("omr_retx_rdp_chk: key piece without an outstanding request");

  a_piece_two :
  assert property (@(posedge clk) disable iff (rst) s_rtxr_valid |-> pcs_in_req < 2)
  else $error("omr_retx_rdp_chk: more than two pieces for one key request");

  // Completions and reports
  int sct_open;
  always_ff @(posedge clk) begin
    if (rst) begin
      sct_open <= 0;
    end else begin
      sct_open <= sct_open + int'(m_sct_valid && m_sct_ready) - int'(s_sct_cpl_valid);
    end
  end

  a_cpl_due :
  assert property (@(posedge clk) disable iff (rst) s_sct_cpl_valid |-> sct_open > 0)
  else $error("omr_retx_rdp_chk: completion without an outstanding scatter");

  a_rpt_room :
  assert property (@(posedge clk) disable iff (rst) fl_new |-> rpt_s_ready)
  else $error("omr_retx_rdp_chk: failure report lost (report FIFO full)");

  // One free per job, in job order: the checker queues each job's frame and end flag.
  logic [RXH_W:0] jobq[$];
  logic [1:0] endq[$];  // {frees its frame (job end), Read end} per scatter
  logic cpl_d;  // a completion was taken in the previous cycle
  logic [1:0] end_d;  // its flags
  always_ff @(posedge clk) begin
    if (!rst) begin
      if (s_job_valid && s_job_ready) begin
        jobq.push_back({s_job_end, s_job_handle});
      end
      if (m_sct_valid && m_sct_ready && m_sct_free) begin
        if (jobq.size() == 0) begin
          $error("omr_retx_rdp_chk: frame freed without a job");
        end else begin
          if (jobq[0][RXH_W-1:0] != m_sct_handle) begin
            $error("omr_retx_rdp_chk: frame %0d freed, job order expects %0d", m_sct_handle,
                   jobq[0][RXH_W-1:0]);
          end
          if (jobq[0][RXH_W] != sc_end_reg) begin
            $error("omr_retx_rdp_chk: Read-end mark not on the free of the Read's last job");
          end
          void'(jobq.pop_front());
        end
      end
      if (m_sct_valid && m_sct_ready) begin
        endq.push_back({sc_free_reg, sc_end_reg});
      end
      // The completion stage signals a completion's Read end and job end one cycle later.
      if (cpl_d && end_done != end_d[0]) begin
        $error("omr_retx_rdp_chk: Read end signalled on the wrong completion");
      end
      if (cpl_d && job_done != end_d[1]) begin
        $error("omr_retx_rdp_chk: job end signalled on the wrong completion");
      end
      if (!cpl_d && (end_done || job_done)) begin
        $error("omr_retx_rdp_chk: Read end or job end signalled without a completion");
      end
      cpl_d <= s_sct_cpl_valid && endq.size() != 0;
      if (s_sct_cpl_valid && endq.size() != 0) begin
        end_d <= endq[0];
        void'(endq.pop_front());
      end
    end else begin
      jobq.delete();
      endq.delete();
      cpl_d <= 1'b0;
    end
  end

  a_stage_write :
  assert property (@(posedge clk) disable iff (rst) fr_wr |-> fr_wr_ready && fr_init)
  else $error("omr_retx_rdp_chk: completion stage's failure-record write refused");

  a_end_mark_free :
  assert property (@(posedge clk) disable iff (rst) m_sct_valid && sc_end_reg |-> m_sct_free)
  else $error("omr_retx_rdp_chk: Read-end mark on a scatter that does not free its frame");

  a_zero_write :
  assert property (@(posedge clk) disable iff (rst)
      m_sct_valid && m_sct_len == 13'd0 |-> m_sct_addr == 48'd0)
  else $error("omr_retx_rdp_chk: zero-length scatter with an address");

endmodule

bind omr_retx_rdp omr_retx_rdp_chk #(
    .QID_W(QID_W),
    .RXH_W(RXH_W)
) u_omr_retx_rdp_chk (
    .clk            (clk),
    .rst            (rst),
    .s_job_valid    (s_job_valid),
    .s_job_ready    (s_job_ready),
    .s_job_qid      (s_job_qid),
    .s_job_handle   (s_job_handle),
    .s_job_plen     (s_job_plen),
    .s_job_end      (s_job_end),
    .m_rtx_valid    (m_rtx_valid),
    .m_rtx_ready    (m_rtx_ready),
    .m_rtx_va       (m_rtx_va),
    .m_rtx_len      (m_rtx_len),
    .s_rtxr_valid   (s_rtxr_valid),
    .s_rtxr_last    (s_rtxr_last),
    .m_sct_valid    (m_sct_valid),
    .m_sct_ready    (m_sct_ready),
    .m_sct_addr     (m_sct_addr),
    .m_sct_len      (m_sct_len),
    .m_sct_handle   (m_sct_handle),
    .m_sct_free     (m_sct_free),
    .s_sct_cpl_valid(s_sct_cpl_valid),
    .m_err_valid    (m_err_valid),
    .m_err_ready    (m_err_ready),
    .m_err_qid      (m_err_qid),
    .m_err_code     (m_err_code),
    .rsv_reg        (rsv_reg),
    .pcs_count      (pcs_count),
    .fl_new         (fl_new),
    .rpt_s_ready    (rpt_s_ready),
    .sc_end_reg     (sc_end_reg),
    .sc_free_reg    (sc_free_reg),
    .end_done       (end_done),
    .job_done       (job_done),
    .fr_wr          (fr_set || fr_clr),
    .fr_wr_ready    (fr_ready[0]),
    .fr_init        (fr_init)
);
