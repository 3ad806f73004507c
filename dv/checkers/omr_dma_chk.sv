// omr_dma_chk: bound checker of omr_dma, on its ports.
// AXI4 manager rules: address and data channels held until accepted, INCR full-width bursts of
// at most 1 KB that never cross 4 KB, bus-aligned addresses, distinct IDs among outstanding
// bursts, W beats and wlast matching AW order and lengths, no W beat presented before its
// burst's AW has been presented, bready always high, outstanding counts and gauges within
// AXI_RD_OUT / AXI_WR_OUT. W bursts are matched to AWs in presentation order, whichever of the
// AW and W handshakes comes first (the memory may take W beats before AW). Event bits 0 to 3,
// 12 and 15 one cycle after their port events. Client rules:
// response channels held, gather keep and err placement, one scatter accepted per cycle with
// consecutive sequence numbers, the retirement pointer moving by at most one (or forward
// after an acknowledge of a held scatter error) and never past the sequence count,
// completions one-hot. Request assumptions of the interface chapter
// (lengths, gather fragments, clients holding their requests) are asserted as well.
module omr_dma_chk #(
    parameter int DATA_W      = 512,
    parameter int AXI_ID_W    = 6,
    parameter int AXI_RD_OUT  = 64,
    parameter int AXI_WR_OUT  = 32,
    parameter int RXBUF_BYTES = 65536
) (
    input logic                                  clk,
    input logic                                  rst,
    // read request channels: descriptor, context, key unit, gather request, gather response
    input logic [                           4:0] rq_valid,
    input logic [                           4:0] rq_ready,
    input logic [                      5*48-1:0] rq_addr,
    input logic [                      5*13-1:0] rq_len,
    input logic [                           1:0] g_first,
    input logic [                           1:0] g_last,
    input logic [                           1:0] g_err,
    // read response channels: valid, ready, last
    input logic [                           2:0] rr_valid,
    input logic [                           2:0] rr_ready,
    input logic [                           2:0] rr_last,
    input logic [              3*(DATA_W+9)-1:0] rr_payload,
    // gather payload channels
    input logic [                           1:0] go_valid,
    input logic [                           1:0] go_ready,
    input logic [                           1:0] go_last,
    input logic [                           1:0] go_err,
    input logic [              2*(DATA_W/8)-1:0] go_keep,
    input logic [                  2*DATA_W-1:0] go_data,
    // write requests and data: context, completion
    input logic [                           1:0] wr_valid,
    input logic [                           1:0] wr_ready,
    input logic [                      2*13-1:0] wr_len,
    input logic [                           1:0] wd_valid,
    input logic [                           1:0] wd_ready,
    // scatter
    input logic [                           1:0] sc_valid,
    input logic [                           1:0] sc_ready,
    input logic [                      2*13-1:0] sc_len,
    input logic [                          15:0] scr_seq,
    input logic [                          15:0] sct_seq,
    input logic [                          15:0] scat_retire,
    input logic                                  scat_err_ack,
    input logic [                           3:0] cpl_valid,
    input logic                                  rxb_free_valid,
    input logic [                          15:0] ev_pulse,
    // RX buffer read port
    input logic                                  rxb_rd_valid,
    input logic                                  rxb_rd_ready,
    input logic [$clog2(RXBUF_BYTES/256)+13-1:0] rxb_rd_payload,
    input logic [                          12:0] rxb_rd_off,
    // AXI
    input logic [                  AXI_ID_W-1:0] awid,
    input logic [                          47:0] awaddr,
    input logic [                           7:0] awlen,
    input logic [                           2:0] awsize,
    input logic [                           1:0] awburst,
    input logic                                  awvalid,
    input logic                                  awready,
    input logic [                    DATA_W-1:0] wdata,
    input logic [                  DATA_W/8-1:0] wstrb,
    input logic                                  wlast,
    input logic                                  wvalid,
    input logic                                  wready,
    input logic [                  AXI_ID_W-1:0] bid,
    input logic [                           1:0] bresp,
    input logic                                  bvalid,
    input logic                                  bready,
    input logic [                  AXI_ID_W-1:0] arid,
    input logic [                          47:0] araddr,
    input logic [                           7:0] arlen,
    input logic [                           2:0] arsize,
    input logic [                           1:0] arburst,
    input logic                                  arvalid,
    input logic                                  arready,
    input logic [                  AXI_ID_W-1:0] rid,
    input logic [                           1:0] rresp,
    input logic                                  rlast,
    input logic                                  rvalid,
    input logic                                  rready,
    input logic [      $clog2(AXI_RD_OUT+1)-1:0] rd_outstanding,
    input logic [      $clog2(AXI_WR_OUT+1)-1:0] wr_outstanding
);

  localparam int KEEP_W = DATA_W / 8;
  localparam int LANE_W = $clog2(KEEP_W);

  // ------------------------------------------------------------------------------------------
  // Shadow state: outstanding IDs, AW lengths awaiting W, W bursts started
  // ------------------------------------------------------------------------------------------
  // aw_len_q holds the lengths of the AWs presented whose W burst has not ended, oldest first;
  // w_done_q the lengths of W bursts that ended before their AW was presented (only if the
  // engine broke a_w_after_aw; kept so that the lengths are still compared in order).
  bit         rd_busy                    [1<<AXI_ID_W];
  int         rd_beats                   [1<<AXI_ID_W];
  bit         rd_err                     [1<<AXI_ID_W];
  int         rd_cnt;
  bit         wr_busy                    [1<<AXI_ID_W];
  int         wr_cnt;
  int         aw_len_q                   [          $];
  int         w_done_q                   [          $];
  int         w_beat;
  int         w_len;
  int         aw_seen;
  int         w_bursts;
  int         seq_cnt;
  logic       aw_pend_q;
  logic       r_end_q;
  logic       b_q;
  logic       aw_new;
  logic [5:0] ev_exp;
  logic [5:0] ev_exp_q;

  wire        ar_hs = arvalid && arready;
  wire        r_hs = rvalid && rready;
  wire        aw_hs = awvalid && awready;
  wire        w_hs = wvalid && wready;
  wire        b_hs = bvalid && bready;

  // An AW presented in this cycle for the first time (not held from an earlier cycle).
  assign aw_new = awvalid && !aw_pend_q;

  // Length of the AW of the W burst in progress (its first beat is the next W beat when
  // w_beat is 0), or 0 while that AW has not been presented.
  always_comb begin
    w_len = 0;
    if (aw_len_q.size() > 0) w_len = aw_len_q[0];
    else if (aw_new && w_done_q.size() == 0) w_len = int'(awlen) + 1;
  end

  // Port events of ev_pulse bits 0 to 3, 12 and 15, in the cycle they happen.
  assign ev_exp = {
    rxb_free_valid,
    |(sc_valid & sc_ready),
    b_hs && bresp[1],
    r_hs && rlast && (rresp[1] || rd_err[rid]),
    aw_hs,
    ar_hs
  };

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int i = 0; i < (1 << AXI_ID_W); i++) begin
        rd_busy[i] <= 1'b0;
        wr_busy[i] <= 1'b0;
      end
      rd_cnt <= 0;
      wr_cnt <= 0;
      aw_len_q.delete();
      w_done_q.delete();
      ev_exp_q  <= '0;
      w_beat    <= 0;
      aw_seen   <= 0;
      w_bursts  <= 0;
      seq_cnt   <= 0;
      aw_pend_q <= 1'b0;
      r_end_q   <= 1'b0;
      b_q       <= 1'b0;
    end else begin
      aw_pend_q <= awvalid && !awready;
      r_end_q   <= r_hs && rlast;
      b_q       <= b_hs;
      ev_exp_q  <= ev_exp;
      if (ar_hs) begin
        rd_busy[arid]  <= 1'b1;
        rd_beats[arid] <= int'(arlen) + 1;
        rd_err[arid]   <= 1'b0;
      end
      if (r_hs) begin
        rd_beats[rid] <= rd_beats[rid] - 1;
        if (rresp[1]) rd_err[rid] <= 1'b1;
        if (rlast) rd_busy[rid] <= 1'b0;
      end
      rd_cnt <= rd_cnt + int'(ar_hs) - int'(r_hs && rlast);
      if (aw_hs) wr_busy[awid] <= 1'b1;
      if (b_hs) wr_busy[bid] <= 1'b0;
      wr_cnt <= wr_cnt + int'(aw_hs) - int'(b_hs);
      // The AW matches the oldest W burst without one: an ended one (w_done_q) or else the
      // one in progress or the next one (aw_len_q). Handled before the W beat of this cycle,
      // so that an AW presented in the cycle of its burst's last W beat is matched to it.
      if (aw_new) begin
        aw_seen <= aw_seen + 1;
        if (w_done_q.size() > 0) void'(w_done_q.pop_front());
        else aw_len_q.push_back(int'(awlen) + 1);
      end
      if (w_hs) begin
        if (w_beat == 0) w_bursts <= w_bursts + 1;
        if (wlast) begin
          w_beat <= 0;
          if (aw_len_q.size() > 0) void'(aw_len_q.pop_front());
          else w_done_q.push_back(w_beat + 1);
        end else w_beat <= w_beat + 1;
      end
      seq_cnt <= seq_cnt + int'(|(sc_valid & sc_ready));
    end
  end

  // The gauges count a burst until its last R beat or its B has been registered, one cycle
  // after the handshake.
  // ------------------------------------------------------------------------------------------
  // AXI read address and data
  // ------------------------------------------------------------------------------------------
  omr_stream_chk #(
      .W  ($bits({arid, araddr, arlen, arsize, arburst})),
      .MSG("omr_dma_chk: AR changed or dropped before arready")
  ) a_ar_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(arvalid),
      .ready(arready),
      .data ({arid, araddr, arlen, arsize, arburst})
  );

  a_ar_burst :
  assert property (@(posedge clk) disable iff (rst) arvalid |-> arburst == 2'b01 &&
      arsize == 3'(LANE_W) && araddr[LANE_W-1:0] == '0 && (int'(arlen) + 1) * KEEP_W <= 1024 &&
      int'(araddr[11:0]) + (int'(arlen) + 1) * KEEP_W <= 4096)
  else $error("omr_dma_chk: read burst not INCR, full width, aligned, <= 1 KB inside 4 KB");

  a_ar_id_free :
  assert property (@(posedge clk) disable iff (rst) ar_hs |-> !rd_busy[arid])
  else $error("omr_dma_chk: read ID %0d issued while outstanding", arid);

  a_rd_out :
  assert property (@(posedge clk) disable iff (rst) rd_cnt <= AXI_RD_OUT &&
      int'(rd_outstanding) == rd_cnt + int'(r_end_q))
  else $error("omr_dma_chk: %0d reads outstanding, gauge %0d", rd_cnt, rd_outstanding);

  // Memory-side rules the engine relies on: R only for outstanding IDs, rlast on the last.
  a_r_id :
  assert property (@(posedge clk) disable iff (rst) r_hs |-> rd_busy[rid] &&
      (rlast == (rd_beats[rid] == 1)))
  else $error("omr_dma_chk: R beat for ID %0d not outstanding or wrong rlast", rid);

  // ------------------------------------------------------------------------------------------
  // AXI write address, data, response
  // ------------------------------------------------------------------------------------------
  omr_stream_chk #(
      .W  ($bits({awid, awaddr, awlen, awsize, awburst})),
      .MSG("omr_dma_chk: AW changed or dropped before awready")
  ) a_aw_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(awvalid),
      .ready(awready),
      .data ({awid, awaddr, awlen, awsize, awburst})
  );

  a_aw_burst :
  assert property (@(posedge clk) disable iff (rst) awvalid |-> awburst == 2'b01 &&
      awsize == 3'(LANE_W) && awaddr[LANE_W-1:0] == '0 && (int'(awlen) + 1) * KEEP_W <= 1024 &&
      int'(awaddr[11:0]) + (int'(awlen) + 1) * KEEP_W <= 4096)
  else $error("omr_dma_chk: write burst not INCR, full width, aligned, <= 1 KB inside 4 KB");

  a_aw_id_free :
  assert property (@(posedge clk) disable iff (rst) aw_hs |-> !wr_busy[awid])
  else $error("omr_dma_chk: write ID %0d issued while outstanding", awid);

  a_wr_out :
  assert property (@(posedge clk) disable iff (rst) wr_cnt <= AXI_WR_OUT &&
      int'(wr_outstanding) == wr_cnt + int'(b_q))
  else $error("omr_dma_chk: %0d writes outstanding, gauge %0d", wr_cnt, wr_outstanding);

  omr_stream_chk #(
      .W  ($bits({wdata, wstrb, wlast})),
      .MSG("omr_dma_chk: W changed or dropped before wready")
  ) a_w_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(wvalid),
      .ready(wready),
      .data ({wdata, wstrb, wlast})
  );

  // The engine presents a W burst's first beat (and so every beat) only once the burst's AW
  // has been presented, in this cycle at the latest (DMA chapter); the handshakes may come
  // in either order.
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (rst) wvalid && w_beat == 0 |->
      aw_seen + int'(aw_new) > w_bursts)
  else $error("omr_dma_chk: W burst presented before its AW");

  a_wlast :
  assert property (@(posedge clk) disable iff (rst) w_hs && w_len > 0 |->
      wlast == (w_beat == w_len - 1))
  else $error("omr_dma_chk: wlast does not match the AW length");

  a_wlen_done :
  assert property (@(posedge clk) disable iff (rst) aw_new && w_done_q.size() > 0 |->
      w_done_q[0] == int'(awlen) + 1)
  else $error("omr_dma_chk: W burst ended before its AW with a length other than the AW's");

  a_w_strb :
  assert property (@(posedge clk) disable iff (rst) wvalid |-> wstrb != '0)
  else $error("omr_dma_chk: W beat without any strobe");

  a_b_id :
  assert property (@(posedge clk) disable iff (rst) b_hs |-> wr_busy[bid])
  else $error("omr_dma_chk: B for write ID %0d not outstanding", bid);

  a_bready :
  assert property (@(posedge clk) disable iff (rst) bready)
  else $error("omr_dma_chk: bready low");

  // ------------------------------------------------------------------------------------------
  // Client channels
  // ------------------------------------------------------------------------------------------
  genvar c;
  generate
    for (c = 0; c < 5; c++) begin : g_rq
      omr_stream_chk #(
          .W  ($bits({rq_addr[48*c+:48], rq_len[13*c+:13]})),
          .MSG("omr_dma_chk: read request %0d dropped or changed before ready"),
          .IDX(c)
      ) a_rq_hold (
          .clk  (clk),
          .rst  (rst),
          .valid(rq_valid[c]),
          .ready(rq_ready[c]),
          .data ({rq_addr[48*c+:48], rq_len[13*c+:13]})
      );

      a_rq_len :
      assert property (@(posedge clk) disable iff (rst) rq_valid[c] |-> rq_len[13*c+:13] <= 4096
          && (c >= 3 || rq_len[13*c+:13] != 0))
      else $error("omr_dma_chk: read request %0d length out of range", c);
    end
    for (c = 0; c < 2; c++) begin : g_gather
      a_frag_page :
      assert property (@(posedge clk) disable iff (rst) rq_valid[3+c] |->
          int'(rq_addr[48*(3+c)+:12]) + int'(rq_len[13*(3+c)+:13]) <= 4096)
      else $error("omr_dma_chk: gather fragment crosses 4 KB");

      // A zero-length fragment is a whole packet without payload (interface chapter).
      a_frag_zero :
      assert property (@(posedge clk) disable iff (rst) rq_valid[3+c] &&
          rq_len[13*(3+c)+:13] == 0 |-> g_first[c] && g_last[c])
      else $error("omr_dma_chk: zero-length gather fragment inside a packet");

      omr_stream_chk #(
          .W($bits(
              {go_data[DATA_W*c+:DATA_W], go_keep[KEEP_W*c+:KEEP_W], {go_last[c], go_err[c]}}
          )),
          .MSG("omr_dma_chk: gather payload %0d dropped or changed before ready"),
          .IDX(c)
      ) a_go_hold (
          .clk  (clk),
          .rst  (rst),
          .valid(go_valid[c]),
          .ready(go_ready[c]),
          .data ({go_data[DATA_W*c+:DATA_W], go_keep[KEEP_W*c+:KEEP_W], {go_last[c], go_err[c]}})
      );

      a_go_keep :
      assert property (@(posedge clk) disable iff (rst) go_valid[c] |->
          (go_last[c] ? (go_keep[KEEP_W*c+:KEEP_W] != '0 &&
          ((go_keep[KEEP_W*c+:KEEP_W] + 1'b1) & go_keep[KEEP_W*c+:KEEP_W]) == '0) :
          go_keep[KEEP_W*c+:KEEP_W] == '1))
      else $error("omr_dma_chk: gather keep not all ones, or last keep not contiguous");

      a_go_err :
      assert property (@(posedge clk) disable iff (rst) go_valid[c] && go_err[c] |-> go_last[c])
      else $error("omr_dma_chk: gather err before the packet's last beat");
    end
    for (c = 0; c < 3; c++) begin : g_rr
      omr_stream_chk #(
          .W  ($bits({rr_payload[(DATA_W+9)*c+:DATA_W+9], rr_last[c]})),
          .MSG("omr_dma_chk: read response %0d dropped or changed before ready"),
          .IDX(c)
      ) a_rr_hold (
          .clk  (clk),
          .rst  (rst),
          .valid(rr_valid[c]),
          .ready(rr_ready[c]),
          .data ({rr_payload[(DATA_W+9)*c+:DATA_W+9], rr_last[c]})
      );
    end
    for (c = 0; c < 2; c++) begin : g_wr
      a_wr_len :
      assert property (@(posedge clk) disable iff (rst) wr_valid[c] |->
          wr_len[13*c+:13] != 0 && wr_len[13*c+:13] <= 4096)
      else $error("omr_dma_chk: write request %0d length out of range", c);

      a_sc_len :
      assert property (@(posedge clk) disable iff (rst) sc_valid[c] |-> sc_len[13*c+:13] <= 4096)
      else $error("omr_dma_chk: scatter request %0d length above 4096", c);
    end
  endgenerate

  a_one_scatter :
  assert property (@(posedge clk) disable iff (rst) !(sc_ready[0] && sc_ready[1]))
  else $error("omr_dma_chk: both scatter ports ready in one cycle");

  a_seq :
  assert property (@(posedge clk) disable iff (rst) scr_seq == sct_seq &&
      int'(scr_seq) == int'(seq_cnt[15:0]))
  else $error("omr_dma_chk: scatter sequence number %0d, expected %0d", scr_seq, seq_cnt);

  // An acknowledge releases the pointer from a held error to the next held one or to the
  // retired count: a step forward of any size.
  a_retire_step :
  assert property (@(posedge clk) disable iff (rst) 1'b1 |=> scat_retire == $past(
      scat_retire
  ) || scat_retire == $past(
      scat_retire
  ) + 16'd1 || ($past(
      scat_err_ack
  ) && 16'(scat_retire - $past(
      scat_retire
  )) < 16'h8000))
  else $error("omr_dma_chk: retirement pointer moved by more than one");

  a_retire_bound :
  assert property (@(posedge clk) disable iff (rst) 16'(scr_seq - scat_retire) < 16'h8000)
  else $error("omr_dma_chk: retirement pointer passed the sequence count");

  // ev_pulse is registered: each port event shows one cycle after it (DMA chapter, Events).
  a_ev_port :
  assert property (@(posedge clk) disable iff (rst) {
      ev_pulse[15], ev_pulse[12], ev_pulse[3:0]} == ev_exp_q)
  else
    $error(
        "omr_dma_chk: ev_pulse bits 0-3/12/15 %b, events one cycle earlier %b",
        {
          ev_pulse[15], ev_pulse[12], ev_pulse[3:0]
        },
        ev_exp_q
    );

  a_cpl_onehot :
  assert property (@(posedge clk) disable iff (rst) $onehot0(cpl_valid))
  else $error("omr_dma_chk: two write completions in one cycle");

  omr_stream_chk #(
      .W  ($bits(rxb_rd_payload)),
      .MSG("omr_dma_chk: RX buffer read dropped or changed before ready")
  ) a_rxb_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(rxb_rd_valid),
      .ready(rxb_rd_ready),
      .data (rxb_rd_payload)
  );

  a_rxb_align :
  assert property (@(posedge clk) disable iff (rst) rxb_rd_valid |-> rxb_rd_off[LANE_W-1:0] == '0)
  else $error("omr_dma_chk: RX buffer read offset not beat aligned");

  // Write data may wait for its request, but clients hold what they offer.
  generate
    for (c = 0; c < 2; c++) begin : g_wd
      a_wr_hold :
      assert property (@(posedge clk) disable iff (rst) wr_valid[c] && !wr_ready[c] |=> wr_valid[c])
      else $error("omr_dma_chk: write request %0d dropped before ready", c);
      a_wd_hold :
      assert property (@(posedge clk) disable iff (rst) wd_valid[c] && !wd_ready[c] |=> wd_valid[c])
      else $error("omr_dma_chk: write data %0d dropped before ready", c);
      a_sc_hold :
      assert property (@(posedge clk) disable iff (rst) sc_valid[c] && !sc_ready[c] |=> sc_valid[c])
      else $error("omr_dma_chk: scatter request %0d dropped before ready", c);
    end
  endgenerate

endmodule

bind omr_dma omr_dma_chk #(
    .DATA_W     (DATA_W),
    .AXI_ID_W   (AXI_ID_W),
    .AXI_RD_OUT (AXI_RD_OUT),
    .AXI_WR_OUT (AXI_WR_OUT),
    .RXBUF_BYTES(RXBUF_BYTES)
) u_omr_dma_chk (
    .clk(clk),
    .rst(rst),
    .rq_valid({s_grsp_valid, s_greq_valid, s_ktu_rd_valid, s_ctx_rd_valid, s_desc_rd_valid}),
    .rq_ready({s_grsp_ready, s_greq_ready, s_ktu_rd_ready, s_ctx_rd_ready, s_desc_rd_ready}),
    .rq_addr({s_grsp_addr, s_greq_addr, s_ktu_rd_addr, s_ctx_rd_addr, s_desc_rd_addr}),
    .rq_len({s_grsp_len, s_greq_len, s_ktu_rd_len, s_ctx_rd_len, s_desc_rd_len}),
    .g_first({s_grsp_first, s_greq_first}),
    .g_last({s_grsp_last, s_greq_last}),
    .g_err({s_grsp_err, s_greq_err}),
    .rr_valid({m_ktu_rdr_valid, m_ctx_rdr_valid, m_desc_rdr_valid}),
    .rr_ready({m_ktu_rdr_ready, m_ctx_rdr_ready, m_desc_rdr_ready}),
    .rr_last({m_ktu_rdr_last, m_ctx_rdr_last, m_desc_rdr_last}),
    .rr_payload({
      m_ktu_rdr_data,
      m_ktu_rdr_tag,
      m_ktu_rdr_err,
      m_ctx_rdr_data,
      m_ctx_rdr_tag,
      m_ctx_rdr_err,
      m_desc_rdr_data,
      m_desc_rdr_tag,
      m_desc_rdr_err
    }),
    .go_valid({m_grsp_data_valid, m_greq_data_valid}),
    .go_ready({m_grsp_data_ready, m_greq_data_ready}),
    .go_last({m_grsp_data_last, m_greq_data_last}),
    .go_err({m_grsp_data_err, m_greq_data_err}),
    .go_keep({m_grsp_data_keep, m_greq_data_keep}),
    .go_data({m_grsp_data_data, m_greq_data_data}),
    .wr_valid({s_cpl_wr_valid, s_ctx_wr_valid}),
    .wr_ready({s_cpl_wr_ready, s_ctx_wr_ready}),
    .wr_len({s_cpl_wr_len, s_ctx_wr_len}),
    .wd_valid({s_cpl_wrd_valid, s_ctx_wrd_valid}),
    .wd_ready({s_cpl_wrd_ready, s_ctx_wrd_ready}),
    .sc_valid({s_sct_valid, s_scr_valid}),
    .sc_ready({s_sct_ready, s_scr_ready}),
    .sc_len({s_sct_len, s_scr_len}),
    .scr_seq(m_scr_seq),
    .sct_seq(m_sct_seq),
    .scat_retire(m_scat_retire),
    .scat_err_ack(scat_err_ack),
    .cpl_valid({m_sct_cpl_valid, m_scr_cpl_valid, m_cpl_wrc_valid, m_ctx_wrc_valid}),
    .rxb_free_valid(m_rxb_free_valid),
    .ev_pulse(ev_pulse),
    .rxb_rd_valid(m_rxb_rd_valid),
    .rxb_rd_ready(m_rxb_rd_ready),
    .rxb_rd_payload({m_rxb_rd_handle, m_rxb_rd_off}),
    .rxb_rd_off(m_rxb_rd_off),
    .awid(m_axi_awid),
    .awaddr(m_axi_awaddr),
    .awlen(m_axi_awlen),
    .awsize(m_axi_awsize),
    .awburst(m_axi_awburst),
    .awvalid(m_axi_awvalid),
    .awready(m_axi_awready),
    .wdata(m_axi_wdata),
    .wstrb(m_axi_wstrb),
    .wlast(m_axi_wlast),
    .wvalid(m_axi_wvalid),
    .wready(m_axi_wready),
    .bid(m_axi_bid),
    .bresp(m_axi_bresp),
    .bvalid(m_axi_bvalid),
    .bready(m_axi_bready),
    .arid(m_axi_arid),
    .araddr(m_axi_araddr),
    .arlen(m_axi_arlen),
    .arsize(m_axi_arsize),
    .arburst(m_axi_arburst),
    .arvalid(m_axi_arvalid),
    .arready(m_axi_arready),
    .rid(m_axi_rid),
    .rresp(m_axi_rresp),
    .rlast(m_axi_rlast),
    .rvalid(m_axi_rvalid),
    .rready(m_axi_rready),
    .rd_outstanding(rd_outstanding),
    .wr_outstanding(wr_outstanding)
);
