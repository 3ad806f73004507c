// omr_txb_ing_chk: bound checker of omr_txb_ing (one TX frame builder ingress class).
// Frames in flight (both counts: up to m_frm and up to m_sum or the drop of a gather-error
// frame's sums) stay within PEND_DEPTH; none of the per-frame queues is written while full
// (they are sized for every frame in flight); the commit count never underflows and a frame
// with rows leaves only when committed; payload is taken only in the payload phase; the flush
// phase exists only at 512 bits; the header-only class never takes payload or writes rows;
// m_frm, m_sum, m_wr and s_hd hold rules.
`include "omr_defs.vh"

module omr_txb_ing_chk #(
    parameter int DATA_W     = 512,
    parameter int PAYLOAD    = 1,
    parameter int ROW_AW     = 8,
    parameter int ROW_BASE   = 0,
    parameter int ROW_NUM    = 128,
    parameter int PEND_DEPTH = 8
) (
    input logic                            clk,
    input logic                            rst,
    input logic [                     1:0] phase_reg,
    input logic [$clog2(PEND_DEPTH+1)-1:0] inflight_reg,
    input logic [$clog2(PEND_DEPTH+1)-1:0] sumfl_reg,
    input logic [$clog2(PEND_DEPTH+1)-1:0] commit_cnt,
    input logic                            frame_done,
    input logic                            frame_load,
    input logic                            frm_pop,
    input logic                            pend_has_rows,
    input logic                            pend_s_ready,
    input logic                            finq_s_ready,
    input logic                            crc_out_valid,
    input logic                            crcq_s_ready,
    input logic                            fin_out_valid,
    input logic                            outq_s_ready,
    input logic                            psq_push,
    input logic                            psq_room,
    input logic                            s_data_valid,
    input logic                            s_data_ready,
    input logic                            m_wr_valid,
    input logic                            m_wr_ready,
    input logic [              ROW_AW-1:0] m_wr_addr,
    input logic [                     1:0] m_wr_mask,
    input logic                            m_frm_valid,
    input logic                            m_frm_ready,
    input logic [           `OMR_HD_W-1:0] m_frm_desc,
    input logic [              ROW_AW-1:0] m_frm_row,
    input logic                            m_frm_err,
    input logic [                    15:0] m_frm_ip_csum,
    input logic                            m_sum_valid,
    input logic                            m_sum_ready,
    input logic [                    15:0] m_sum_udp_csum,
    input logic [                    31:0] m_sum_crc,
    input logic [                    15:0] m_sum_raw_ip,
    input logic [                     3:0] m_sum_raw_patch
);

  localparam logic [1:0] PH_PAY = 2'd2;
  localparam logic [1:0] PH_FLUSH = 2'd3;

  a_inflight_max :
  assert property (@(posedge clk) disable iff (rst) 32'(inflight_reg) <= PEND_DEPTH)
  else $error("omr_txb_ing_chk: %0d frames in flight above PEND_DEPTH", inflight_reg);

  a_sumfl_max :
  assert property (@(posedge clk) disable iff (rst) 32'(sumfl_reg) <= PEND_DEPTH)
  else $error("omr_txb_ing_chk: %0d frames without their sums taken, above PEND_DEPTH", sumfl_reg);

  a_load_room :
  assert property (@(posedge clk) disable iff (rst) frame_load |->
      32'(inflight_reg) < PEND_DEPTH && 32'(sumfl_reg) < PEND_DEPTH)
  else $error("omr_txb_ing_chk: frame started without room");

  a_pendq_room :
  assert property (@(posedge clk) disable iff (rst) frame_done |-> pend_s_ready && finq_s_ready)
  else $error("omr_txb_ing_chk: frame queue written while full");

  a_crcq_room :
  assert property (@(posedge clk) disable iff (rst) crc_out_valid |-> crcq_s_ready)
  else $error("omr_txb_ing_chk: CRC result queue written while full");

  a_outq_room :
  assert property (@(posedge clk) disable iff (rst) fin_out_valid |-> outq_s_ready)
  else $error("omr_txb_ing_chk: checksum result queue written while full");

  a_psq_room :
  assert property (@(posedge clk) disable iff (rst) psq_push |-> psq_room)
  else $error("omr_txb_ing_chk: payload sum queue written while full");

  a_commit_max :
  assert property (@(posedge clk) disable iff (rst) 32'(commit_cnt) <= 32'(inflight_reg))
  else $error("omr_txb_ing_chk: more committed frames than frames in flight");

  a_commit_pop :
  assert property (@(posedge clk) disable iff (rst) frm_pop && pend_has_rows |-> commit_cnt != '0)
  else $error("omr_txb_ing_chk: frame left before its rows were written");

  a_pay_phase :
  assert property (@(posedge clk) disable iff (rst) s_data_ready |-> phase_reg == PH_PAY)
  else $error("omr_txb_ing_chk: payload taken outside the payload phase");

  a_flush_half :
  assert property (@(posedge clk) disable iff (rst) phase_reg == PH_FLUSH |-> DATA_W > 256)
  else $error("omr_txb_ing_chk: flush phase without the half-beat CRC stream");

  a_nopay :
  assert property (@(posedge clk) disable iff (rst) PAYLOAD == 0 |-> !s_data_ready && !m_wr_valid)
  else $error("omr_txb_ing_chk: header-only class took payload or wrote a row");

  a_wr_range :
  assert property (@(posedge clk) disable iff (rst) m_wr_valid |->
      32'(m_wr_addr) >= ROW_BASE && 32'(m_wr_addr) < ROW_BASE + ROW_NUM && m_wr_mask[0])
  else $error("omr_txb_ing_chk: row write outside the class ring or without its low half");

  omr_stream_chk #(
      .W  ($bits({m_wr_addr, m_wr_mask})),
      .MSG("omr_txb_ing_chk: row write request dropped or changed before its grant")
  ) a_wr_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_wr_valid),
      .ready(m_wr_ready),
      .data ({m_wr_addr, m_wr_mask})
  );

  omr_stream_chk #(
      .W  ($bits({m_frm_desc, m_frm_row, m_frm_err, m_frm_ip_csum})),
      .MSG("omr_txb_ing_chk: finished frame dropped or changed before it was taken")
  ) a_frm_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_frm_valid),
      .ready(m_frm_ready),
      .data ({m_frm_desc, m_frm_row, m_frm_err, m_frm_ip_csum})
  );

  omr_stream_chk #(
      .W  ($bits({m_sum_udp_csum, m_sum_crc, m_sum_raw_ip, m_sum_raw_patch})),
      .MSG("omr_txb_ing_chk: a frame's sums dropped or changed before they were taken")
  ) a_sum_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_sum_valid),
      .ready(m_sum_ready),
      .data ({m_sum_udp_csum, m_sum_crc, m_sum_raw_ip, m_sum_raw_patch})
  );

  a_frm_row_range :
  assert property (@(posedge clk) disable iff (rst) m_frm_valid && PAYLOAD == 1 &&
      pend_has_rows |-> 32'(m_frm_row) >= ROW_BASE && 32'(m_frm_row) < ROW_BASE + ROW_NUM)
  else $error("omr_txb_ing_chk: frame's first row outside the class ring");

  a_data_hold :
  assert property (@(posedge clk) disable iff (rst) s_data_valid && !s_data_ready |=> s_data_valid)
  else $error("omr_txb_ing_chk: payload valid dropped before ready");

endmodule

bind omr_txb_ing omr_txb_ing_chk #(
    .DATA_W    (DATA_W),
    .PAYLOAD   (PAYLOAD),
    .ROW_AW    (ROW_AW),
    .ROW_BASE  (ROW_BASE),
    .ROW_NUM   (ROW_NUM),
    .PEND_DEPTH(PEND_DEPTH)
) u_omr_txb_ing_chk (
    .clk            (clk),
    .rst            (rst),
    .phase_reg      (phase_reg),
    .inflight_reg   (inflight_reg),
    .sumfl_reg      (sumfl_reg),
    .commit_cnt     (commit_cnt),
    .frame_done     (frame_done),
    .frame_load     (frame_load),
    .frm_pop        (frm_pop),
    .pend_has_rows  (pend_has_rows),
    .pend_s_ready   (pend_s_ready),
    .finq_s_ready   (finq_s_ready),
    .crc_out_valid  (crc_out_valid),
    .crcq_s_ready   (crcq_s_ready),
    .fin_out_valid  (fin_out_valid),
    .outq_s_ready   (outq_s_ready),
    .psq_push       (psq_push),
    .psq_room       (psq_room),
    .s_data_valid   (s_data_valid),
    .s_data_ready   (s_data_ready),
    .m_wr_valid     (m_wr_valid),
    .m_wr_ready     (m_wr_ready),
    .m_wr_addr      (m_wr_addr),
    .m_wr_mask      (m_wr_mask),
    .m_frm_valid    (m_frm_valid),
    .m_frm_ready    (m_frm_ready),
    .m_frm_desc     (m_frm_desc),
    .m_frm_row      (m_frm_row),
    .m_frm_err      (m_frm_err),
    .m_frm_ip_csum  (m_frm_ip_csum),
    .m_sum_valid    (m_sum_valid),
    .m_sum_ready    (m_sum_ready),
    .m_sum_udp_csum (m_sum_udp_csum),
    .m_sum_crc      (m_sum_crc),
    .m_sum_raw_ip   (m_sum_raw_ip),
    .m_sum_raw_patch(m_sum_raw_patch)
);
