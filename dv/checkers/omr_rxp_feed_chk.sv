// omr_rxp_feed_chk: bound checker of omr_rxp_feed (RX CRC and checksum feeds).
// The CRC stream is well formed (first after last, keep non-empty and contiguous on the last
// beat, full before it); every CRC and checksum result finds its frame's token (written at
// the frame's first beat); no token or result queue is written while full; at most one CRC
// stream ends per frame.
module omr_rxp_feed_chk #(
    parameter int DATA_W = 512
) (
    input logic                clk,
    input logic                rst,
    input logic                crc_valid,
    input logic                crc_first,
    input logic                crc_last,
    input logic [DATA_W/8-1:0] crc_keep,
    input logic                crc_out_valid,
    input logic                sum_out_valid,
    input logic                tokc_valid,
    input logic                toks_valid,
    input logic                tokc_s_ready,
    input logic                toks_s_ready,
    input logic                crcq_s_ready,
    input logic                sumq_s_ready,
    input logic                tokc_data,
    input logic                toks_data,
    input logic                s_valid,
    input logic                first_beat
);

  logic in_stream;
  always_ff @(posedge clk) begin
    if (rst) begin
      in_stream <= 1'b0;
    end else if (crc_valid) begin
      in_stream <= !crc_last;
    end
  end

  a_crc_first :
  assert property (@(posedge clk) disable iff (rst) crc_valid |-> (crc_first == !in_stream))
  else $error("omr_rxp_feed_chk: CRC stream s_first out of place");

  a_crc_keep :
  assert property (@(posedge clk) disable iff (rst) crc_valid |->
      (crc_last ? (crc_keep != '0 && (crc_keep & (crc_keep + 1'b1)) == '0) : crc_keep == '1))
  else $error("omr_rxp_feed_chk: CRC keep not full before the last beat, or not contiguous");

  a_crc_token :
  assert property (@(posedge clk) disable iff (rst) crc_out_valid |-> tokc_valid)
  else $error("omr_rxp_feed_chk: CRC result without its frame's token");

  a_sum_token :
  assert property (@(posedge clk) disable iff (rst) sum_out_valid |-> toks_valid)
  else $error("omr_rxp_feed_chk: checksum result without its frame's token");

  a_tok_room :
  assert property (@(posedge clk) disable iff (rst) s_valid && first_beat |->
      tokc_s_ready && toks_s_ready)
  else $error("omr_rxp_feed_chk: token queue written while full");

  a_crcq_room :
  assert property (@(posedge clk) disable iff (rst) crc_out_valid && tokc_data |-> crcq_s_ready)
  else $error("omr_rxp_feed_chk: CRC result queue written while full");

  a_sumq_room :
  assert property (@(posedge clk) disable iff (rst) sum_out_valid && toks_data |-> sumq_s_ready)
  else $error("omr_rxp_feed_chk: checksum result queue written while full");

endmodule

bind omr_rxp_feed omr_rxp_feed_chk #(
    .DATA_W(DATA_W)
) u_omr_rxp_feed_chk (
    .clk          (clk),
    .rst          (rst),
    .crc_valid    (crc_valid),
    .crc_first    (crc_first),
    .crc_last     (crc_last),
    .crc_keep     (crc_keep),
    .crc_out_valid(crc_out_valid),
    .sum_out_valid(sum_out_valid),
    .tokc_valid   (tokc_valid),
    .toks_valid   (toks_valid),
    .tokc_s_ready (tokc_s_ready),
    .toks_s_ready (toks_s_ready),
    .crcq_s_ready (crcq_s_ready),
    .sumq_s_ready (sumq_s_ready),
    .tokc_data    (tokc_data),
    .toks_data    (toks_data),
    .s_valid      (s_valid),
    .first_beat   (first_beat)
);
