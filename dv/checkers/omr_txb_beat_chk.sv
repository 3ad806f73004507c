// omr_txb_beat_chk: bound checker of omr_txb_beat (TX frame builder beat generator).
// Jobs and rows are taken only when offered; payload beats used never exceed the frame's
// payload beat count and the beat index never passes the frame's last beat; the generator's
// beat offer is held until taken; keep is full before the last beat and non-empty and
// contiguous on it; m_* hold rules.
module omr_txb_beat_chk #(
    parameter int DATA_W = 512,
    parameter int CNT_W  = 8
) (
    input logic                clk,
    input logic                rst,
    input logic                s_job_valid,
    input logic                s_job_ready,
    input logic                s_row_valid,
    input logic                s_row_ready,
    input logic                active_reg,
    input logic [   CNT_W-1:0] beat_reg,
    input logic [   CNT_W-1:0] pbc_reg,
    input logic [   CNT_W-1:0] f_pb_reg,
    input logic [   CNT_W-1:0] f_last_beat_reg,
    input logic                out_valid,
    input logic                out_ready,
    input logic                is_last,
    input logic [DATA_W/8-1:0] keep,
    input logic                m_valid,
    input logic                m_ready,
    input logic [  DATA_W-1:0] m_data,
    input logic [DATA_W/8-1:0] m_keep,
    input logic                m_last
);

  a_job_offer :
  assert property (@(posedge clk) disable iff (rst) s_job_ready |-> s_job_valid)
  else $error("omr_txb_beat_chk: job taken while not offered");

  a_row_offer :
  assert property (@(posedge clk) disable iff (rst) s_row_ready |-> s_row_valid)
  else $error("omr_txb_beat_chk: row taken while not offered");

  a_pbc_max :
  assert property (@(posedge clk) disable iff (rst) active_reg |-> pbc_reg <= f_pb_reg)
  else $error("omr_txb_beat_chk: more payload beats used than the frame has");

  a_beat_max :
  assert property (@(posedge clk) disable iff (rst) active_reg |-> beat_reg <= f_last_beat_reg)
  else $error("omr_txb_beat_chk: beat index past the frame's last beat");

  a_offer_hold :
  assert property (@(posedge clk) disable iff (rst) out_valid && !out_ready |=> out_valid)
  else $error("omr_txb_beat_chk: beat offer withdrawn before it was taken");

  a_keep :
  assert property (@(posedge clk) disable iff (rst) out_valid |->
      (is_last ? (keep != '0 && (keep & (keep + 1'b1)) == '0) : keep == '1))
  else $error("omr_txb_beat_chk: beat keep not full, or last-beat keep not contiguous");

  omr_stream_chk #(
      .W  ($bits({m_data, m_keep, m_last})),
      .MSG("omr_txb_beat_chk: output beat dropped or changed before it was taken")
  ) a_m_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_valid),
      .ready(m_ready),
      .data ({m_data, m_keep, m_last})
  );

endmodule

bind omr_txb_beat omr_txb_beat_chk #(
    .DATA_W(DATA_W),
    .CNT_W (CNT_W)
) u_omr_txb_beat_chk (
    .clk            (clk),
    .rst            (rst),
    .s_job_valid    (s_job_valid),
    .s_job_ready    (s_job_ready),
    .s_row_valid    (s_row_valid),
    .s_row_ready    (s_row_ready),
    .active_reg     (active_reg),
    .beat_reg       (beat_reg),
    .pbc_reg        (pbc_reg),
    .f_pb_reg       (f_pb_reg),
    .f_last_beat_reg(f_last_beat_reg),
    .out_valid      (out_valid),
    .out_ready      (out_ready),
    .is_last        (is_last),
    .keep           (keep),
    .m_valid        (m_valid),
    .m_ready        (m_ready),
    .m_data         (m_data),
    .m_keep         (m_keep),
    .m_last         (m_last)
);
