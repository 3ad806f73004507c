// omr_async_fifo_chk: bound checker of omr_async_fifo.
// Write side (wr_clk): channel rule for COMMIT = 1, no write beyond DEPTH entries, a frame of
// at most DEPTH beats for COMMIT = 1, no overflow pulse for COMMIT = 1, and every Gray value
// that crosses changing by at most one bit per wr_clk cycle except at the handshake clear.
// The Gray checks start at a side's first clear after its reset: before it, a Gray register
// may still hold a power-up value that does not match its binary pointer (the other side
// ignores it until the clear).
// Framing: the checker follows the writer's frames, through every reset with WR_RST_FRAMING = 0
// (only a joint reset of more than 16 write cycles, power-up, clears them), cleared by wr_rst
// with WR_RST_FRAMING = 1 (the writer is reset with the write side), and flags a frame's first beat written while the writer is inside a frame. COMMIT = 0: every
// wr_overflow pulse is matched by one abort beat, written or owed; a frame starts only when no
// abort beat is owed; inside a frame an entry is free for its abort beat; an owed abort beat
// is written in the first running cycle with a free entry and no beat offered.
// Read side (rd_clk): channel rule, m_abort only with m_last, no gap inside a frame for
// COMMIT = 1, Gray read pointer stepping by at most one bit, rreq and ack never both high.
module omr_async_fifo_chk #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 16,
    parameter int COMMIT = 1,
    parameter int PEND_W = 16,
    parameter int WR_RST_FRAMING = 0
) (
    input logic                   wr_clk,
    input logic                   wr_rst,
    input logic                   s_valid,
    input logic                   s_ready,
    input logic [      WIDTH-1:0] s_data,
    input logic                   s_last,
    input logic                   wr_overflow,
    input logic                   rd_clk,
    input logic                   rd_rst,
    input logic                   m_valid,
    input logic                   m_ready,
    input logic [      WIDTH-1:0] m_data,
    input logic                   m_last,
    input logic                   m_abort,
    input logic [$clog2(DEPTH):0] wr_gray_reg,
    input logic [$clog2(DEPTH):0] wfrm_gray_reg,
    input logic [$clog2(DEPTH):0] rd_gray_reg,
    input logic [$clog2(DEPTH):0] w_count,
    input logic                   w_write,
    input logic                   w_write_abort,
    input logic                   w_in_frame_reg,
    input logic [     PEND_W-1:0] w_pend_reg,
    input logic                   w_normal,
    input logic                   w_flush_start,
    input logic                   rrst_w_sync,
    input logic                   w_clear,
    input logic                   r_clear,
    input logic                   r_rreq_reg,
    input logic                   r_ack_reg
);

  int unsigned             frame_beats;
  logic                    s_wait;
  logic                    s_held;
  logic                    m_wait;
  logic                    m_held;
  logic                    m_mid;
  logic        [WIDTH+1:0] s_prev;
  logic        [WIDTH+1:0] m_prev;
  logic                    wr_open;
  logic                    pend_sat;
  int unsigned             owed;
  logic                    w_first;
  logic                    w_cleared;
  logic                    r_cleared;

  // Payload of the previous cycle, for the channel rules ($stable of a concatenation).
  always_ff @(posedge wr_clk) s_prev <= {s_last, 1'b0, s_data};
  always_ff @(posedge rd_clk) m_prev <= {m_last, m_abort, m_data};

  assign s_wait = s_valid && !s_ready;
  assign s_held = s_valid && (s_prev == {s_last, 1'b0, s_data});
  assign m_wait = m_valid && !m_ready;
  assign m_held = m_valid && (m_prev == {m_last, m_abort, m_data});
  assign m_mid  = m_valid && m_ready && !m_last;

  always_ff @(posedge wr_clk) begin
    if (wr_rst) begin
      frame_beats <= 0;
    end else if (s_valid && s_ready) begin
      frame_beats <= s_last ? 0 : frame_beats + 1;
    end
  end

  // The writer's framing as the interface defines it: a transfer (every valid beat with
  // COMMIT = 0) without s_last opens a frame. WR_RST_FRAMING = 0: it is followed through every
  // reset of either side or both; only both resets at once (rd_rst seen by the write side
  // during wr_rst) for this cycle and the 16 before it are a full reset (Common cells chapter,
  // omr_async_fifo). WR_RST_FRAMING = 1: the writer is reset with the write side.
  int unsigned joint_run;

  always_ff @(posedge wr_clk) joint_run <= (wr_rst && rrst_w_sync) ? joint_run + 1 : 0;

  always_ff @(posedge wr_clk) begin
    if (wr_rst && ((rrst_w_sync && joint_run >= 16) || WR_RST_FRAMING != 0)) begin
      wr_open <= 1'b0;
    end else if (s_valid && (COMMIT == 0 || s_ready)) begin
      wr_open <= !s_last;
    end
  end

  // COMMIT = 0: abort beats owed, counted from wr_overflow pulses and abort-beat writes. An
  // owed count at its maximum (pend_sat) lets frames share an abort beat, so the count check
  // stops until the next wr_rst.
  always_ff @(posedge wr_clk) begin
    if (wr_rst) begin
      owed     <= 0;
      pend_sat <= 1'b0;
    end else begin
      owed     <= owed + 32'(wr_overflow) - 32'(w_write_abort);
      pend_sat <= pend_sat || (w_pend_reg == {PEND_W{1'b1}});
    end
  end

  // The pointers have been cleared by a handshake since the side's reset.
  always_ff @(posedge wr_clk) begin
    if (wr_rst) begin
      w_cleared <= 1'b0;
    end else if (w_clear) begin
      w_cleared <= 1'b1;
    end
  end

  always_ff @(posedge rd_clk) begin
    if (rd_rst) begin
      r_cleared <= 1'b0;
    end else if (r_clear) begin
      r_cleared <= 1'b1;
    end
  end

  // A data beat written that starts a frame.
  assign w_first = w_write && !w_write_abort && !w_in_frame_reg;

  // Write side.
  a_s_hold :
  assert property (@(posedge wr_clk) disable iff (wr_rst || COMMIT == 0) s_wait |=> s_held)
  else $error("omr_async_fifo_chk: s_valid dropped or s_data changed before s_ready");

  a_no_overflow :
  assert property (@(posedge wr_clk) disable iff (wr_rst) w_write |-> 32'(w_count) < DEPTH)
  else $error("omr_async_fifo_chk: entry written into a full FIFO");

  a_frame_len :
  assert property (@(posedge wr_clk) disable iff (wr_rst || COMMIT == 0) frame_beats < DEPTH)
  else $error("omr_async_fifo_chk: COMMIT = 1 frame longer than DEPTH beats");

  a_tail_dropped :
  assert property (@(posedge wr_clk) disable iff (wr_rst) w_first |-> !wr_open)
  else $error("omr_async_fifo_chk: a frame started while the writer was inside a frame");

  a_abort_count :
  assert property (@(posedge wr_clk) disable iff (wr_rst || COMMIT != 0 || pend_sat)
      32'(w_pend_reg) == owed + 32'(wr_overflow))
  else $error("omr_async_fifo_chk: wr_overflow pulses and abort beats do not match");

  a_abort_order :
  assert property (@(posedge wr_clk) disable iff (wr_rst || COMMIT != 0)
      w_first |-> w_pend_reg == '0)
  else $error("omr_async_fifo_chk: a frame started while an abort beat was owed");

  a_abort_room :
  assert property (@(posedge wr_clk) disable iff (wr_rst || COMMIT != 0)
      w_in_frame_reg |-> 32'(w_count) < DEPTH)
  else $error("omr_async_fifo_chk: no entry free for the abort beat of the open frame");

  a_abort_drain :
  assert property (@(posedge wr_clk) disable iff (wr_rst || COMMIT != 0)
      w_pend_reg != '0 && w_normal && !w_flush_start && !s_valid && 32'(w_count) < DEPTH
      |-> w_write_abort)
  else $error("omr_async_fifo_chk: an owed abort beat was not written");

  a_no_ovf_commit :
  assert property (@(posedge wr_clk) disable iff (wr_rst || COMMIT == 0) !wr_overflow)
  else $error("omr_async_fifo_chk: overflow pulse with COMMIT = 1");

  a_wr_gray :
  assert property (@(posedge wr_clk) disable iff (wr_rst || !w_cleared) !$past(
      w_clear
  ) |-> $countones(
      wr_gray_reg ^ $past(wr_gray_reg)
  ) <= 1)
  else $error("omr_async_fifo_chk: write Gray pointer changed by more than one bit");

  a_frm_gray :
  assert property (@(posedge wr_clk) disable iff (wr_rst || !w_cleared) !$past(
      w_clear
  ) |-> $countones(
      wfrm_gray_reg ^ $past(wfrm_gray_reg)
  ) <= 1)
  else $error("omr_async_fifo_chk: frame Gray count changed by more than one bit");

  // Read side.
  a_m_hold :
  assert property (@(posedge rd_clk) disable iff (rd_rst) m_wait |=> m_held)
  else $error("omr_async_fifo_chk: m_valid dropped or m_data changed before m_ready");

  a_abort_last :
  assert property (@(posedge rd_clk) disable iff (rd_rst) m_valid && m_abort |-> m_last)
  else $error("omr_async_fifo_chk: m_abort without m_last");

  a_no_gap :
  assert property (@(posedge rd_clk) disable iff (rd_rst || COMMIT == 0) m_mid |=> m_valid)
  else $error("omr_async_fifo_chk: COMMIT = 1 frame with a gap (underrun)");

  a_rd_gray :
  assert property (@(posedge rd_clk) disable iff (rd_rst || !r_cleared) !$past(
      r_clear
  ) |-> $countones(
      rd_gray_reg ^ $past(rd_gray_reg)
  ) <= 1)
  else $error("omr_async_fifo_chk: read Gray pointer changed by more than one bit");

  a_rreq_ack :
  assert property (@(posedge rd_clk) disable iff (rd_rst) !(r_rreq_reg && r_ack_reg))
  else $error("omr_async_fifo_chk: flush request and acknowledge both high");

endmodule

bind omr_async_fifo omr_async_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .COMMIT(COMMIT),
    .PEND_W(PEND_W),
    .WR_RST_FRAMING(WR_RST_FRAMING)
) u_omr_async_fifo_chk (
    .wr_clk        (wr_clk),
    .wr_rst        (wr_rst),
    .s_valid       (s_valid),
    .s_ready       (s_ready),
    .s_data        (s_data),
    .s_last        (s_last),
    .wr_overflow   (wr_overflow),
    .rd_clk        (rd_clk),
    .rd_rst        (rd_rst),
    .m_valid       (m_valid),
    .m_ready       (m_ready),
    .m_data        (m_data),
    .m_last        (m_last),
    .m_abort       (m_abort),
    .wr_gray_reg   (wr_gray_reg),
    .wfrm_gray_reg (wfrm_gray_reg),
    .rd_gray_reg   (rd_gray_reg),
    .w_count       (w_count),
    .w_write       (w_write),
    .w_write_abort (w_write_abort),
    .w_in_frame_reg(w_in_frame_reg),
    .w_pend_reg    (w_pend_reg),
    .w_normal      (w_normal),
    .w_flush_start (w_flush_start),
    .rrst_w_sync   (rrst_w_sync),
    .w_clear       (w_clear),
    .r_clear       (r_clear),
    .r_rreq_reg    (r_rreq_reg),
    .r_ack_reg     (r_ack_reg)
);
