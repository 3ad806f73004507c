// omr_axi4_chk: bound checker of a top-level wrapper's AXI4 manager port (m_axi_*), written
// from the Unit interfaces chapter (Top-level ports) and the Integration guide (Port timing).
// Manager side: AW, W and AR held with their payload until accepted; INCR bursts only; full
// bus-width size; bursts of at most 1 KB that never cross a 4 KB boundary; wlast on the last
// beat of each AW's burst, in AW order (write data may lead its AW); at most RD_OUT reads and
// WR_OUT writes outstanding; distinct IDs among outstanding reads and among outstanding writes;
// no unknown valid or ready. Subordinate side (the memory model): R and B held until taken, R
// and B only for an outstanding ID.
module omr_axi4_chk #(
    parameter int DATA_W = 512,
    parameter int ID_W   = 6,
    parameter int RD_OUT = 64,
    parameter int WR_OUT = 32
) (
    input logic                clk,
    input logic                rst,
    input logic [    ID_W-1:0] awid,
    input logic [        47:0] awaddr,
    input logic [         7:0] awlen,
    input logic [         2:0] awsize,
    input logic [         1:0] awburst,
    input logic                awvalid,
    input logic                awready,
    input logic [  DATA_W-1:0] wdata,
    input logic [DATA_W/8-1:0] wstrb,
    input logic                wlast,
    input logic                wvalid,
    input logic                wready,
    input logic [    ID_W-1:0] bid,
    input logic [         1:0] bresp,
    input logic                bvalid,
    input logic                bready,
    input logic [    ID_W-1:0] arid,
    input logic [        47:0] araddr,
    input logic [         7:0] arlen,
    input logic [         2:0] arsize,
    input logic [         1:0] arburst,
    input logic                arvalid,
    input logic                arready,
    input logic [    ID_W-1:0] rid,
    input logic [         1:0] rresp,
    input logic                rlast,
    input logic                rvalid,
    input logic                rready
);
  localparam int BYTES = DATA_W / 8;
  localparam logic [2:0] SIZE = 3'($clog2(BYTES));
  localparam int NID = 1 << ID_W;
  localparam int MAX_BURST = 1024;
  localparam int BOUNDARY = 4096;

  wire aw_hs = awvalid && awready;
  wire w_hs = wvalid && wready;
  wire ar_hs = arvalid && arready;
  wire r_hs = rvalid && rready;
  wire b_hs = bvalid && bready;

  // Byte address of the last byte of a burst (INCR, full size).
  function automatic logic [47:0] last_byte(logic [47:0] a, logic [7:0] len);
    logic [47:0] nbytes = {40'd0, len} * 48'(BYTES) + 48'(BYTES);
    return (a & ~48'(BYTES - 1)) + nbytes - 48'd1;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Outstanding bursts and W beats matched to AW lengths.
  // ------------------------------------------------------------------------------------------
  int   rd_out;
  int   wr_out;
  int   rd_id_out [NID];
  int   wr_id_out [NID];
  int   aw_len_q  [  $];  // beats of AWs whose data has not all been seen
  int   w_len_q   [  $];  // beats of complete W bursts that lead their AW
  int   w_beat;
  logic wlast_bad;
  logic r_id_bad;
  logic b_id_bad;

  always_ff @(posedge clk) begin
    if (rst) begin
      rd_out <= 0;
      wr_out <= 0;
      aw_len_q.delete();
      w_len_q.delete();
      w_beat    <= 0;
      wlast_bad <= 1'b0;
      r_id_bad  <= 1'b0;
      b_id_bad  <= 1'b0;
      for (int i = 0; i < NID; i++) begin
        rd_id_out[i] <= 0;
        wr_id_out[i] <= 0;
      end
    end else begin
      wlast_bad <= 1'b0;
      r_id_bad  <= r_hs && rd_id_out[rid] == 0;
      b_id_bad  <= b_hs && wr_id_out[bid] == 0;
      rd_out    <= rd_out + int'(ar_hs) - int'(r_hs && rlast);
      wr_out    <= wr_out + int'(aw_hs) - int'(b_hs);
      for (int i = 0; i < NID; i++) begin
        rd_id_out[i] <= rd_id_out[i] + int'(ar_hs && int'(arid) == i) -
            int'(r_hs && rlast && int'(rid) == i);
        wr_id_out[i] <= wr_id_out[i] + int'(aw_hs && int'(awid) == i) -
            int'(b_hs && int'(bid) == i);
      end
      // W beat accounting: a burst ends at wlast; its beat count must equal the matching AW's.
      if (aw_hs) begin
        if (w_len_q.size() != 0) begin
          if (w_len_q[0] != int'(awlen) + 1) wlast_bad <= 1'b1;
          void'(w_len_q.pop_front());
        end else begin
          aw_len_q.push_back(int'(awlen) + 1);
        end
      end
      if (w_hs) begin
        // (An AW taken in this cycle was queued above, so it is matched here too.)
        if (aw_len_q.size() != 0) begin
          if (wlast != (w_beat + 1 == aw_len_q[0])) wlast_bad <= 1'b1;
        end
        if (wlast) begin
          w_beat <= 0;
          if (aw_len_q.size() != 0) void'(aw_len_q.pop_front());
          else w_len_q.push_back(w_beat + 1);
        end else begin
          w_beat <= w_beat + 1;
        end
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Handshakes
  // ------------------------------------------------------------------------------------------
  omr_stream_chk #(
      .W  ($bits({awid, awaddr, awlen, awsize, awburst})),
      .MSG("omr_axi4_chk: AW valid dropped or payload changed before awready")
  ) a_aw_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(awvalid),
      .ready(awready),
      .data ({awid, awaddr, awlen, awsize, awburst})
  );
  omr_stream_chk #(
      .W  ($bits({wdata, wstrb, wlast})),
      .MSG("omr_axi4_chk: W valid dropped or payload changed before wready")
  ) a_w_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(wvalid),
      .ready(wready),
      .data ({wdata, wstrb, wlast})
  );
  omr_stream_chk #(
      .W  ($bits({arid, araddr, arlen, arsize, arburst})),
      .MSG("omr_axi4_chk: AR valid dropped or payload changed before arready")
  ) a_ar_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(arvalid),
      .ready(arready),
      .data ({arid, araddr, arlen, arsize, arburst})
  );
  omr_stream_chk #(
      .W  ($bits({rid, rresp, rlast})),
      .MSG("omr_axi4_chk: R (memory model) valid dropped or payload changed before rready")
  ) a_r_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(rvalid),
      .ready(rready),
      .data ({rid, rresp, rlast})
  );
  omr_stream_chk #(
      .W  ($bits({bid, bresp})),
      .MSG("omr_axi4_chk: B (memory model) valid dropped or payload changed before bready")
  ) a_b_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(bvalid),
      .ready(bready),
      .data ({bid, bresp})
  );
  a_known :
  assert property (@(posedge clk) disable iff (rst) !$isunknown(
      {awvalid, wvalid, arvalid, bready, rready}
  ))
  else $error("omr_axi4_chk: unknown valid or ready from the manager");

  // ------------------------------------------------------------------------------------------
  // Burst shape
  // ------------------------------------------------------------------------------------------
  a_aw_incr :
  assert property (@(posedge clk) disable iff (rst) awvalid |-> awburst == 2'b01)
  else $error("omr_axi4_chk: AW burst type %0d is not INCR", awburst);
  a_ar_incr :
  assert property (@(posedge clk) disable iff (rst) arvalid |-> arburst == 2'b01)
  else $error("omr_axi4_chk: AR burst type %0d is not INCR", arburst);
  a_aw_size :
  assert property (@(posedge clk) disable iff (rst) awvalid |-> awsize == SIZE)
  else $error("omr_axi4_chk: AW size %0d is not the bus width", awsize);
  a_ar_size :
  assert property (@(posedge clk) disable iff (rst) arvalid |-> arsize == SIZE)
  else $error("omr_axi4_chk: AR size %0d is not the bus width", arsize);
  a_aw_1k :
  assert property (@(posedge clk) disable iff (rst) awvalid |->
      (int'(awlen) + 1) * BYTES <= MAX_BURST)
  else $error("omr_axi4_chk: AW burst of %0d beats is over 1 KB", int'(awlen) + 1);
  a_ar_1k :
  assert property (@(posedge clk) disable iff (rst) arvalid |->
      (int'(arlen) + 1) * BYTES <= MAX_BURST)
  else $error("omr_axi4_chk: AR burst of %0d beats is over 1 KB", int'(arlen) + 1);
  a_aw_4k :
  assert property (@(posedge clk) disable iff (rst) awvalid |-> awaddr[47:12] == last_byte(
      awaddr, awlen
  ) [47:12])
  else $error("omr_axi4_chk: AW burst at 0x%0h, %0d beats, crosses 4 KB", awaddr, awlen + 1);
  a_ar_4k :
  assert property (@(posedge clk) disable iff (rst) arvalid |-> araddr[47:12] == last_byte(
      araddr, arlen
  ) [47:12])
  else $error("omr_axi4_chk: AR burst at 0x%0h, %0d beats, crosses 4 KB", araddr, arlen + 1);
  a_wlast :
  assert property (@(posedge clk) disable iff (rst) !wlast_bad)
  else $error("omr_axi4_chk: wlast not on the last beat of its AW's burst");

  // ------------------------------------------------------------------------------------------
  // Outstanding limits and IDs
  // ------------------------------------------------------------------------------------------
  a_rd_out :
  assert property (@(posedge clk) disable iff (rst) rd_out <= RD_OUT)
  else $error("omr_axi4_chk: %0d reads outstanding, limit %0d", rd_out, RD_OUT);
  a_wr_out :
  assert property (@(posedge clk) disable iff (rst) wr_out <= WR_OUT)
  else $error("omr_axi4_chk: %0d writes outstanding, limit %0d", wr_out, WR_OUT);
  a_ar_id_distinct :
  assert property (@(posedge clk) disable iff (rst) ar_hs |-> rd_id_out[arid] == 0)
  else $error("omr_axi4_chk: read ID %0d issued while a read with that ID is outstanding", arid);
  a_aw_id_distinct :
  assert property (@(posedge clk) disable iff (rst) aw_hs |-> wr_id_out[awid] == 0)
  else $error("omr_axi4_chk: write ID %0d issued while a write with that ID is outstanding", awid);
  a_r_id :
  assert property (@(posedge clk) disable iff (rst) !r_id_bad)
  else $error("omr_axi4_chk: R beat (memory model) for an ID with no read outstanding");
  a_b_id :
  assert property (@(posedge clk) disable iff (rst) !b_id_bad)
  else $error("omr_axi4_chk: B (memory model) for an ID with no write outstanding");
endmodule

bind omr_enclosure_100g omr_axi4_chk #(
    .DATA_W(512),
    .ID_W  (6),
    .RD_OUT(64),
    .WR_OUT(32)
) u_omr_axi4_chk (
    .clk    (core_clk),
    .rst    (core_rst),
    .awid   (m_axi_awid),
    .awaddr (m_axi_awaddr),
    .awlen  (m_axi_awlen),
    .awsize (m_axi_awsize),
    .awburst(m_axi_awburst),
    .awvalid(m_axi_awvalid),
    .awready(m_axi_awready),
    .wdata  (m_axi_wdata),
    .wstrb  (m_axi_wstrb),
    .wlast  (m_axi_wlast),
    .wvalid (m_axi_wvalid),
    .wready (m_axi_wready),
    .bid    (m_axi_bid),
    .bresp  (m_axi_bresp),
    .bvalid (m_axi_bvalid),
    .bready (m_axi_bready),
    .arid   (m_axi_arid),
    .araddr (m_axi_araddr),
    .arlen  (m_axi_arlen),
    .arsize (m_axi_arsize),
    .arburst(m_axi_arburst),
    .arvalid(m_axi_arvalid),
    .arready(m_axi_arready),
    .rid    (m_axi_rid),
    .rresp  (m_axi_rresp),
    .rlast  (m_axi_rlast),
    .rvalid (m_axi_rvalid),
    .rready (m_axi_rready)
);

bind omr_boot_25g omr_axi4_chk #(
    .DATA_W(128),
    .ID_W  (6),
    .RD_OUT(8),
    .WR_OUT(8)
) u_omr_axi4_chk (
    .clk    (core_clk),
    .rst    (core_rst),
    .awid   (m_axi_awid),
    .awaddr (m_axi_awaddr),
    .awlen  (m_axi_awlen),
    .awsize (m_axi_awsize),
    .awburst(m_axi_awburst),
    .awvalid(m_axi_awvalid),
    .awready(m_axi_awready),
    .wdata  (m_axi_wdata),
    .wstrb  (m_axi_wstrb),
    .wlast  (m_axi_wlast),
    .wvalid (m_axi_wvalid),
    .wready (m_axi_wready),
    .bid    (m_axi_bid),
    .bresp  (m_axi_bresp),
    .bvalid (m_axi_bvalid),
    .bready (m_axi_bready),
    .arid   (m_axi_arid),
    .araddr (m_axi_araddr),
    .arlen  (m_axi_arlen),
    .arsize (m_axi_arsize),
    .arburst(m_axi_arburst),
    .arvalid(m_axi_arvalid),
    .arready(m_axi_arready),
    .rid    (m_axi_rid),
    .rresp  (m_axi_rresp),
    .rlast  (m_axi_rlast),
    .rvalid (m_axi_rvalid),
    .rready (m_axi_rready)
);
