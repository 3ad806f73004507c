// omr_txb_pair_chk: bound checker of the TX frame builder's descriptor table by frame handle.
// Every descriptor written starts exactly once: a handle is written only while it has no
// descriptor waiting, and a frame starts only with a handle whose descriptor is waiting. The
// frames of one queue start in the order of their descriptors (a sequence number per queue,
// taken at the write and compared at the start). A frame with payload starts only while its
// handle is on the payload stream's head, or, with the stream empty, on the beat announced for
// the next cycle, which must then be at the head. An offered frame is one whose descriptor
// waits, with the descriptor and sums written at its handle, and it is held, with its handle,
// descriptor and sums, until it starts.
`include "omr_defs.vh"

module omr_txb_pair_chk #(
    parameter int NH    = 64,
    parameter int QID_W = 16
) (
    input logic                  clk,
    input logic                  rst,
    input logic                  s_valid,
    input logic [ `OMR_HD_W-1:0] s_desc,
    input logic [          15:0] s_ip_csum,
    input logic [          15:0] s_udp_sum,
    input logic [$clog2(NH)-1:0] s_hdl,
    input logic                  s_data_valid,
    input logic [$clog2(NH)-1:0] s_data_hdl,
    input logic                  s_next_valid,
    input logic [$clog2(NH)-1:0] s_next_hdl,
    input logic                  m_valid,
    input logic                  m_ready,
    input logic [ `OMR_HD_W-1:0] m_desc,
    input logic [          15:0] m_ip_csum,
    input logic [          15:0] m_udp_sum,
    input logic [$clog2(NH)-1:0] m_hdl
);

  localparam int LEN_W = `OMR_FLEN_W;

  bit                           waiting                                      [NH];
  int unsigned                  seq_h                                        [NH];
  int unsigned                  qid_h                                        [NH];
  logic        [`OMR_HD_W+31:0] word_h                                       [NH];
  int unsigned                  wr_seq                                       [int unsigned];
  int unsigned                  st_seq                                       [int unsigned];

  wire                          start = m_valid && m_ready;
  wire                          m_pays = m_desc[`OMR_HD_PAYLEN+:LEN_W] != '0;

  always_ff @(posedge clk) begin
    if (rst) begin
      foreach (waiting[h]) waiting[h] <= 1'b0;
      wr_seq.delete();
      st_seq.delete();
    end else begin
      int unsigned q;
      if (m_valid) begin
        a_offer_word :
        assert (waiting[m_hdl] && {m_udp_sum, m_ip_csum, m_desc} == word_h[m_hdl])
        else
          $error(
              "omr_txb_pair_chk: frame %0d offered without its descriptor and sums waiting", m_hdl
          );
      end
      if (start) begin
        q = qid_h[m_hdl];
        a_start_waiting :
        assert (waiting[m_hdl])
        else $error("omr_txb_pair_chk: frame %0d started without a descriptor waiting", m_hdl);
        a_start_queue_order :
        assert (st_seq.exists(q) && seq_h[m_hdl] == st_seq[q])
        else
          $error(
              "omr_txb_pair_chk: frame %0d of queue %0d started out of descriptor order", m_hdl, q
          );
        a_start_payload_head :
        assert (!m_pays || (s_data_valid && s_data_hdl == m_hdl) ||
                (!s_data_valid && s_next_valid && s_next_hdl == m_hdl))
        else $error("omr_txb_pair_chk: frame %0d with payload started off the payload head", m_hdl);
        st_seq[q] = seq_h[m_hdl] + 1;
        waiting[m_hdl] <= 1'b0;
      end
      if (s_valid) begin
        q = int'(s_desc[`OMR_HD_QID+:QID_W]);
        a_write_free :
        assert (!waiting[s_hdl] || (start && m_hdl == s_hdl))
        else $error("omr_txb_pair_chk: handle %0d written while its descriptor waits", s_hdl);
        if (!wr_seq.exists(q)) begin
          wr_seq[q] = 0;
          st_seq[q] = 0;
        end
        seq_h[s_hdl]  <= wr_seq[q];
        qid_h[s_hdl]  <= q;
        word_h[s_hdl] <= {s_udp_sum, s_ip_csum, s_desc};
        wr_seq[q] = wr_seq[q] + 1;
        waiting[s_hdl] <= 1'b1;
      end
    end
  end

  // A frame started on the announced beat finds that beat at the head in the next cycle.
  wire early = start && m_pays && !s_data_valid;

  a_early_head :
  assert property (@(posedge clk) disable iff (rst) early |=> s_data_valid && s_data_hdl == $past(
      m_hdl
  ))
  else $error("omr_txb_pair_chk: announced payload beat not at the head in the next cycle");

  omr_stream_chk #(
      .W  ($bits({m_hdl, m_desc, m_ip_csum, m_udp_sum})),
      .MSG("omr_txb_pair_chk: offered frame changed or withdrawn before it started")
  ) a_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(m_valid),
      .ready(m_ready),
      .data ({m_hdl, m_desc, m_ip_csum, m_udp_sum})
  );

endmodule

bind omr_txb_pair omr_txb_pair_chk #(
    .NH   (NH),
    .QID_W(QID_W)
) u_omr_txb_pair_chk (
    .clk         (clk),
    .rst         (rst),
    .s_valid     (s_valid),
    .s_desc      (s_desc),
    .s_ip_csum   (s_ip_csum),
    .s_udp_sum   (s_udp_sum),
    .s_hdl       (s_hdl),
    .s_data_valid(s_data_valid),
    .s_data_hdl  (s_data_hdl),
    .s_next_valid(s_next_valid),
    .s_next_hdl  (s_next_hdl),
    .m_valid     (m_valid),
    .m_ready     (m_ready),
    .m_desc      (m_desc),
    .m_ip_csum   (m_ip_csum),
    .m_udp_sum   (m_udp_sum),
    .m_hdl       (m_hdl)
);
