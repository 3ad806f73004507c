// omr_txpath_lat_probe: per-unit split of the doorbell-to-first-TX-beat latency.
// Bound to omr_top. After each SQ doorbell taken by the scheduler it records, in core_clk
// cycles from the doorbell, the first handshake of each stage of the requester TX path and
// prints one line at the first MAC TX beat that follows:
//   LATSPLIT db dsp ctx_req ctx_rsp dreq drsp hdr gat frag ar rdata txf mac
// (dispatch taken by the segmenter, context READ taken, its response, block request taken,
// block response, header descriptor taken by the TX frame builder, first gather piece taken
// by the key unit, first translated fragment taken by the DMA engine, first AXI read address,
// first gather beat into the TX frame builder, first beat into the TX FIFO, first MAC beat).
// A stage that did not occur is printed as -1. It is a measurement aid for single-message
// runs (e2e_write1_*), not a check: it asserts nothing and decides no verdict. Build it with
// the file lists dv/probes/omr_txpath_lat.f (top-level bench) or omr_txpath_e2e.f (end-to-end
// bench).
module omr_txpath_lat_probe (
    input logic clk,
    input logic rst,
    input logic mac_clk,
    input logic db_fire,
    input logic dsp_fire,
    input logic ctx_req_fire,
    input logic ctx_rsp,
    input logic dreq_fire,
    input logic drsp,
    input logic hdr_fire,
    input logic gat_fire,
    input logic frag_fire,
    input logic ar_fire,
    input logic rdata_fire,
    input logic txf_fire,
    input logic mac_fire
);

  localparam int N = 11;
  longint unsigned         cyc;
  longint unsigned         t_db;
  longint                  t         [N];
  bit                      armed;
  int unsigned             db_seq;
  int unsigned             shown_seq;
  logic            [N-1:0] ev;

  assign ev = {
    txf_fire,
    rdata_fire,
    ar_fire,
    frag_fire,
    gat_fire,
    hdr_fire,
    drsp,
    dreq_fire,
    ctx_rsp,
    ctx_req_fire,
    dsp_fire
  };

  always_ff @(posedge clk) begin
    if (rst) begin
      cyc    <= 0;
      armed  <= 1'b0;
      db_seq <= 0;
    end else begin
      cyc <= cyc + 1;
      if (db_fire) begin
        t_db   <= cyc;
        armed  <= 1'b1;
        db_seq <= db_seq + 1;
        for (int i = 0; i < N; i++) t[i] <= -1;
      end else if (armed) begin
        for (int i = 0; i < N; i++) if (ev[i] && t[i] < 0) t[i] <= longint'(cyc - t_db);
      end
    end
  end

  // One line per doorbell, at the first MAC beat after it (the core-domain state is read
  // across the clock domains, which a probe may do in simulation).
  always_ff @(posedge mac_clk) begin
    if (armed && mac_fire && shown_seq != db_seq) begin
      // Two calls: a format string must be one literal, and a line stays within 100 columns.
      $write("LATSPLIT db 0 dsp %0d ctx_req %0d ctx_rsp %0d dreq %0d drsp %0d hdr %0d", t[0], t[1],
             t[2], t[3], t[4], t[5]);
      $display(" gat %0d frag %0d ar %0d rdata %0d txf %0d mac %0d", t[6], t[7], t[8], t[9], t[10],
               longint'(cyc - t_db));
      shown_seq <= db_seq;
    end
  end

endmodule

bind omr_top omr_txpath_lat_probe u_txpath_lat_probe (
    .clk         (clk),
    .rst         (rst),
    .mac_clk     (mac_clk),
    .db_fire     (sqdb_valid && sqdb_ready),
    .dsp_fire    (dsp_valid && dsp_ready),
    .ctx_req_fire(ctx_seg_req_valid && ctx_seg_req_ready),
    .ctx_rsp     (ctx_seg_rsp_valid),
    .dreq_fire   (dreq_valid && dreq_ready),
    .drsp        (drsp_valid),
    .hdr_fire    (reqhd_valid && reqhd_ready),
    .gat_fire    (gat_valid && gat_ready),
    .frag_fire   (greq_valid && greq_ready),
    .ar_fire     (m_axi_arvalid && m_axi_arready),
    .rdata_fire  (greq_data_valid && greq_data_ready),
    .txf_fire    (u_txb.tx_valid && u_txb.tx_ready),
    .mac_fire    (m_axis_tx_tvalid && m_axis_tx_tready)
);
