// omr_retx_rdp_sge_chk: bound checker of omr_retx_rdp_sge (SGE walk of read-response
// placement). Channel rules on the part and fetch channels; fetches: 1 to 4 blocks, one fetch
// outstanding at a time, a block taken only when offered and only against a fetch; look-up:
// at most one entry matches a job; parts, against the checker's own queue of jobs: in job
// order with the job's frame and Read-end flag, one last part per job, key parts not empty,
// frame offsets consecutive from the job's payload offset, key parts adding up to the
// payload when the job ends on a key part, a direct part without length, and a direct part
// with no error code only for a job without payload.
module omr_retx_rdp_sge_chk #(
    parameter int QID_W  = 15,
    parameter int RXH_W  = 8,
    parameter int RD_ENT = 4
) (
    input logic              clk,
    input logic              rst,
    input logic              s_job_valid,
    input logic              s_job_ready,
    input logic [ RXH_W-1:0] s_job_handle,
    input logic [      12:0] s_job_poff,
    input logic [      12:0] s_job_plen,
    input logic              s_job_end,
    input logic              m_sgf_valid,
    input logic              m_sgf_ready,
    input logic [ QID_W-1:0] m_sgf_qid,
    input logic [      15:0] m_sgf_idx,
    input logic [       2:0] m_sgf_n,
    input logic              s_sgb_valid,
    input logic              s_sgb_ready,
    input logic              m_pt_valid,
    input logic              m_pt_ready,
    input logic              m_pt_dir,
    input logic [       7:0] m_pt_code,
    input logic [ QID_W-1:0] m_pt_qid,
    input logic [      63:0] m_pt_va,
    input logic [      31:0] m_pt_key,
    input logic [      12:0] m_pt_len,
    input logic [ RXH_W-1:0] m_pt_handle,
    input logic [      12:0] m_pt_poff,
    input logic              m_pt_lastpart,
    input logic              m_pt_end,
    input logic [RD_ENT-1:0] hit_vec,
    input logic              ram_re,
    input logic [       4:0] g_reg
);

  omr_stream_chk #(
      .W($bits(
          {
            m_pt_dir,
            m_pt_code,
            m_pt_qid,
            m_pt_va,
            m_pt_key,
            m_pt_len,
            m_pt_handle,
            m_pt_poff,
            m_pt_lastpart,
            m_pt_end
          }
      )),
      .MSG("omr_retx_rdp_sge_chk: part dropped or changed before ready")
  ) a_pt_hold (
      .clk(clk),
      .rst(rst),
      .valid(m_pt_valid),
      .ready(m_pt_ready),
      .data({
        m_pt_dir,
        m_pt_code,
        m_pt_qid,
        m_pt_va,
        m_pt_key,
        m_pt_len,
        m_pt_handle,
        m_pt_poff,
        m_pt_lastpart,
        m_pt_end
      })
  );

  omr_stream_chk #(
      .W  ($bits({m_sgf_qid, m_sgf_idx, m_sgf_n})),
      .MSG("omr_retx_rdp_sge_chk: fetch command dropped or changed before ready")
  ) a_sgf_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_sgf_valid),
      .ready(m_sgf_ready),
      .data ({m_sgf_qid, m_sgf_idx, m_sgf_n})
  );

  a_sgf_n :
  assert property (@(posedge clk) disable iff (rst)
      m_sgf_valid |-> m_sgf_n >= 3'd1 && m_sgf_n <= 3'd4)
  else $error("omr_retx_rdp_sge_chk: fetch of %0d blocks", m_sgf_n);

  a_sgb_take :
  assert property (@(posedge clk) disable iff (rst) s_sgb_ready |-> s_sgb_valid)
  else $error("omr_retx_rdp_sge_chk: block taken while none is offered");

  a_hit_one :
  assert property (@(posedge clk) disable iff (rst) $onehot0(hit_vec))
  else $error("omr_retx_rdp_sge_chk: a job matches two entries");

  a_slot :
  assert property (@(posedge clk) disable iff (rst) ram_re |-> g_reg < 5'd18)
  else $error("omr_retx_rdp_sge_chk: SGE slot %0d read", g_reg);

  // Fetches: the checker counts the blocks still due.
  int blk_due;
  always_ff @(posedge clk) begin
    if (rst) begin
      blk_due <= 0;
    end else begin
      if (m_sgf_valid && m_sgf_ready && blk_due != 0) begin
        $error("omr_retx_rdp_sge_chk: second fetch while %0d blocks are due", blk_due);
      end
      if (s_sgb_valid && s_sgb_ready && blk_due == 0 && !(m_sgf_valid && m_sgf_ready)) begin
        $error("omr_retx_rdp_sge_chk: block taken without a fetch");
      end
      blk_due <= blk_due + ((m_sgf_valid && m_sgf_ready) ? int'(m_sgf_n) : 0) -
          int'(s_sgb_valid && s_sgb_ready);
    end
  end

  // Parts against the jobs, in order.
  typedef struct packed {
    logic [RXH_W-1:0] handle;
    logic [12:0]      poff;
    logic [12:0]      plen;
    logic             rd_end;
  } job_t;
  job_t jobq                                                [$];
  int   placed;  // bytes of the head job's key parts so far
  int   nparts;  // parts of the head job so far

  always_ff @(posedge clk) begin
    if (rst) begin
      jobq.delete();
      placed <= 0;
      nparts <= 0;
    end else begin
      if (s_job_valid && s_job_ready) begin
        jobq.push_back('{s_job_handle, s_job_poff, s_job_plen, s_job_end});
      end
      if (m_pt_valid && m_pt_ready) begin
        if (jobq.size() == 0) begin
          $error("omr_retx_rdp_sge_chk: part without a job");
        end else begin
          if (m_pt_handle != jobq[0].handle || m_pt_end != jobq[0].rd_end) begin
            $error("omr_retx_rdp_sge_chk: part of frame %0d, job order expects frame %0d",
                   m_pt_handle, jobq[0].handle);
          end
          if (int'(m_pt_poff) != int'(jobq[0].poff) + placed) begin
            $error("omr_retx_rdp_sge_chk: part at frame offset %0d, expected %0d", m_pt_poff,
                   int'(jobq[0].poff) + placed);
          end
          if (!m_pt_dir && m_pt_len == 13'd0) begin
            $error("omr_retx_rdp_sge_chk: empty key part");
          end
          if (m_pt_dir && m_pt_len != 13'd0) begin
            $error("omr_retx_rdp_sge_chk: direct part with a length");
          end
          if (!m_pt_dir && placed + int'(m_pt_len) > int'(jobq[0].plen)) begin
            $error("omr_retx_rdp_sge_chk: parts exceed the payload of %0d bytes", jobq[0].plen);
          end
          if (m_pt_dir && m_pt_code == 8'h00 && (jobq[0].plen != 13'd0 || nparts != 0)) begin
            $error("omr_retx_rdp_sge_chk: direct part without error for a job with payload");
          end
          if (m_pt_lastpart) begin
            if (!m_pt_dir && placed + int'(m_pt_len) != int'(jobq[0].plen)) begin
              $error("omr_retx_rdp_sge_chk: job placed %0d of %0d bytes", placed + int'(m_pt_len),
                     jobq[0].plen);
            end
            void'(jobq.pop_front());
            placed <= 0;
            nparts <= 0;
          end else begin
            if (m_pt_dir) begin
              $error("omr_retx_rdp_sge_chk: direct part that is not a job's last");
            end
            placed <= placed + int'(m_pt_len);
            nparts <= nparts + 1;
          end
        end
      end
    end
  end

endmodule

bind omr_retx_rdp_sge omr_retx_rdp_sge_chk #(
    .QID_W (QID_W),
    .RXH_W (RXH_W),
    .RD_ENT(RD_ENT)
) u_omr_retx_rdp_sge_chk (
    .clk          (clk),
    .rst          (rst),
    .s_job_valid  (s_job_valid),
    .s_job_ready  (s_job_ready),
    .s_job_handle (s_job_handle),
    .s_job_poff   (s_job_poff),
    .s_job_plen   (s_job_plen),
    .s_job_end    (s_job_end),
    .m_sgf_valid  (m_sgf_valid),
    .m_sgf_ready  (m_sgf_ready),
    .m_sgf_qid    (m_sgf_qid),
    .m_sgf_idx    (m_sgf_idx),
    .m_sgf_n      (m_sgf_n),
    .s_sgb_valid  (s_sgb_valid),
    .s_sgb_ready  (s_sgb_ready),
    .m_pt_valid   (m_pt_valid),
    .m_pt_ready   (m_pt_ready),
    .m_pt_dir     (m_pt_dir),
    .m_pt_code    (m_pt_code),
    .m_pt_qid     (m_pt_qid),
    .m_pt_va      (m_pt_va),
    .m_pt_key     (m_pt_key),
    .m_pt_len     (m_pt_len),
    .m_pt_handle  (m_pt_handle),
    .m_pt_poff    (m_pt_poff),
    .m_pt_lastpart(m_pt_lastpart),
    .m_pt_end     (m_pt_end),
    .hit_vec      (hit_vec),
    .ram_re       (ram_re),
    .g_reg        (g_reg)
);
