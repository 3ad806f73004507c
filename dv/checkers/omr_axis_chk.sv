// omr_axis_chk: bound checker of a top-level wrapper's AXI4-Stream ports, written from the
// Unit interfaces chapter (Top-level ports) and the Integration guide (Port timing).
// TX (IS_TX = 1, m_axis_tx_*, driven by the block): a beat is held with its payload until
// tready; once a frame's first beat is taken, tvalid is high on every cycle tready is high
// until its last beat (no bubble, the MAC never underruns), except in a frame that a core_clk
// reset cut (it then ends with an abort beat once the reset has crossed); tkeep is all ones on every beat
// but the last and contiguous from bit 0, not empty, on the last.
// RX (IS_TX = 0, s_axis_rx_*, driven by the MAC model, no tready): the same tkeep rules, as a
// check of the model.
module omr_axis_chk #(
    parameter int DATA_W = 512,
    parameter bit IS_TX  = 1'b1
) (
    input logic                clk,
    input logic                rst,
    input logic                core_rst,  // the block's core_clk reset (TX: a cut frame)
    input logic [  DATA_W-1:0] tdata,
    input logic [DATA_W/8-1:0] tkeep,
    input logic                tlast,
    input logic                tuser,
    input logic                tvalid,
    input logic                tready
);
  localparam int KEEP_W = DATA_W / 8;

  wire  hs = tvalid && tready;
  logic in_frame;  // a beat of the frame was taken and its last beat was not

  logic cut_frame;  // a core_clk reset was seen inside this frame

  always_ff @(posedge clk) begin
    if (rst) in_frame <= 1'b0;
    else if (hs) in_frame <= !tlast;
  end

  always_ff @(posedge clk) begin
    if (rst) cut_frame <= 1'b0;
    else if (hs && tlast) cut_frame <= 1'b0;
    else if (core_rst && (in_frame || tvalid)) cut_frame <= 1'b1;
  end

  function automatic bit keep_contig(logic [KEEP_W-1:0] k);
    return (k != '0) && ((k & (k + 1'b1)) == '0);
  endfunction

  a_known :
  assert property (@(posedge clk) disable iff (rst) !$isunknown(
      tvalid
  ) && (!IS_TX || !$isunknown(
      tready
  )))
  else $error("omr_axis_chk: unknown tvalid or tready");
  a_keep_full :
  assert property (@(posedge clk) disable iff (rst) tvalid && !tlast |-> &tkeep)
  else $error("omr_axis_chk: tkeep 0x%0h not all ones before the last beat", tkeep);
  a_keep_last :
  assert property (@(posedge clk) disable iff (rst) tvalid && tlast |-> keep_contig(tkeep))
  else $error("omr_axis_chk: last-beat tkeep 0x%0h not contiguous from bit 0", tkeep);

  if (IS_TX) begin : g_tx
    omr_stream_chk #(
        .W  ($bits({tdata, tkeep, tlast, tuser})),
        .MSG("omr_axis_chk: TX valid dropped or beat changed before tready")
    ) a_hold (
        .clk  (clk),
        .rst  (rst),
        .valid(tvalid),
        .ready(tready),
        .data ({tdata, tkeep, tlast, tuser})
    );
    a_no_bubble :
    assert property (@(posedge clk) disable iff (rst)
        in_frame && !cut_frame && !core_rst && tready |-> tvalid)
    else $error("omr_axis_chk: TX bubble inside a frame while tready is high (underrun)");
  end
endmodule

bind omr_enclosure_100g omr_axis_chk #(
    .DATA_W(512),
    .IS_TX (1'b1)
) u_omr_axis_tx_chk (
    .clk     (mac_clk),
    .rst     (mac_rst),
    .core_rst(core_rst),
    .tdata   (m_axis_tx_tdata),
    .tkeep   (m_axis_tx_tkeep),
    .tlast   (m_axis_tx_tlast),
    .tuser   (m_axis_tx_tuser),
    .tvalid  (m_axis_tx_tvalid),
    .tready  (m_axis_tx_tready)
);

bind omr_enclosure_100g omr_axis_chk #(
    .DATA_W(512),
    .IS_TX (1'b0)
) u_omr_axis_rx_chk (
    .clk     (mac_clk),
    .rst     (mac_rst),
    .core_rst(core_rst),
    .tdata   (s_axis_rx_tdata),
    .tkeep   (s_axis_rx_tkeep),
    .tlast   (s_axis_rx_tlast),
    .tuser   (s_axis_rx_tuser),
    .tvalid  (s_axis_rx_tvalid),
    .tready  (1'b1)
);

bind omr_boot_25g omr_axis_chk #(
    .DATA_W(128),
    .IS_TX (1'b1)
) u_omr_axis_tx_chk (
    .clk     (mac_clk),
    .rst     (mac_rst),
    .core_rst(core_rst),
    .tdata   (m_axis_tx_tdata),
    .tkeep   (m_axis_tx_tkeep),
    .tlast   (m_axis_tx_tlast),
    .tuser   (m_axis_tx_tuser),
    .tvalid  (m_axis_tx_tvalid),
    .tready  (m_axis_tx_tready)
);

bind omr_boot_25g omr_axis_chk #(
    .DATA_W(128),
    .IS_TX (1'b0)
) u_omr_axis_rx_chk (
    .clk     (mac_clk),
    .rst     (mac_rst),
    .core_rst(core_rst),
    .tdata   (s_axis_rx_tdata),
    .tkeep   (s_axis_rx_tkeep),
    .tlast   (s_axis_rx_tlast),
    .tuser   (s_axis_rx_tuser),
    .tvalid  (s_axis_rx_tvalid),
    .tready  (1'b1)
);
