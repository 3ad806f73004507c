// omr_txpath_rate_probe: where the requester TX path waits under load. Bound to omr_top, it
// counts core_clk cycles from the first to the last header descriptor taken by the TX frame
// builder, and in them the cycles in which each hand-off is offered but not taken (the
// consumer holds it up) and in which the segmenter's engine has no message or its next-message
// register is empty. Printed at the end of the simulation as one RATEPROBE line. Like the
// latency probe it is a measurement aid: it asserts nothing.
module omr_txpath_rate_probe (
    input logic clk,
    input logic rst,
    input logic hdr_fire,
    input logic dsp_wait,
    input logic dreq_wait,
    input logic hdr_wait,
    input logic gat_wait,
    input logic frag_wait,
    input logic ar_wait,
    input logic rdata_wait,
    input logic txf_wait,
    input logic eng_idle,
    input logic nx_empty,
    input logic ldq_wait
);

  localparam int N = 11;
  longint unsigned         cyc;
  longint unsigned         t_first;
  longint unsigned         t_last;
  longint unsigned         n_hdr;
  longint unsigned         cnt     [N];
  longint unsigned         snap    [N];
  logic            [N-1:0] w;

  assign w = {
    ldq_wait,
    nx_empty,
    eng_idle,
    txf_wait,
    rdata_wait,
    ar_wait,
    frag_wait,
    gat_wait,
    hdr_wait,
    dreq_wait,
    dsp_wait
  };

  always_ff @(posedge clk) begin
    if (rst) begin
      cyc   <= 0;
      n_hdr <= 0;
      for (int i = 0; i < N; i++) cnt[i] <= 0;
    end else begin
      cyc <= cyc + 1;
      if (n_hdr != 0) for (int i = 0; i < N; i++) if (w[i]) cnt[i] <= cnt[i] + 1;
      if (hdr_fire) begin
        if (n_hdr == 0) t_first <= cyc;
        t_last <= cyc;
        n_hdr  <= n_hdr + 1;
        for (int i = 0; i < N; i++) snap[i] <= cnt[i];
      end
    end
  end

  final begin
    if (n_hdr > 1) begin
      $write("RATEPROBE %m headers %0d cycles %0d dsp_wait %0d dreq_wait %0d", n_hdr,
             t_last - t_first, snap[0], snap[1]);
      $write(" hdr_wait %0d gat_wait %0d frag_wait %0d ar_wait %0d", snap[2], snap[3], snap[4],
             snap[5]);
      $display(" rdata_wait %0d txf_wait %0d eng_idle %0d nx_empty %0d ldq_wait %0d", snap[6],
               snap[7], snap[8], snap[9], snap[10]);
    end
  end

endmodule

bind omr_top omr_txpath_rate_probe u_txpath_rate_probe (
    .clk       (clk),
    .rst       (rst),
    .hdr_fire  (reqhd_valid && reqhd_ready),
    .dsp_wait  (dsp_valid && !dsp_ready),
    .dreq_wait (dreq_valid && !dreq_ready),
    .hdr_wait  (reqhd_valid && !reqhd_ready),
    .gat_wait  (gat_valid && !gat_ready),
    .frag_wait (greq_valid && !greq_ready),
    .ar_wait   (m_axi_arvalid && !m_axi_arready),
    .rdata_wait(greq_data_valid && !greq_data_ready),
    .txf_wait  (u_txb.tx_valid && !u_txb.tx_ready),
    .eng_idle  (!u_seg.u_eng.ac_v_reg),
    .nx_empty  (!u_seg.nx_v),
    .ldq_wait  (u_seg.rq_valid && !u_seg.u_load.ld0_go)
);
