// omr_axil_chk: bound checker of a top-level wrapper's AXI4-Lite subordinate port (s_axil_*),
// written from the Unit interfaces chapter (Top-level ports) and the AXI4-Lite handshake
// rules. Manager side (the firmware agent): AW, W, AR held until accepted. Subordinate side
// (the block): B and R held until taken; a B only for a write whose address and data were
// both accepted and not yet answered, an R only for an accepted, unanswered read; responses
// never unknown while valid.
module omr_axil_chk (
    input logic        clk,
    input logic        rst,
    input logic [23:0] awaddr,
    input logic        awvalid,
    input logic        awready,
    input logic [31:0] wdata,
    input logic [ 3:0] wstrb,
    input logic        wvalid,
    input logic        wready,
    input logic [ 1:0] bresp,
    input logic        bvalid,
    input logic        bready,
    input logic [23:0] araddr,
    input logic        arvalid,
    input logic        arready,
    input logic [31:0] rdata,
    input logic [ 1:0] rresp,
    input logic        rvalid,
    input logic        rready
);
  wire aw_hs = awvalid && awready;
  wire w_hs = wvalid && wready;
  wire b_hs = bvalid && bready;
  wire ar_hs = arvalid && arready;
  wire r_hs = rvalid && rready;

  // Accepted and unanswered: writes need both their address and their data.
  int  aw_cnt;
  int  w_cnt;
  int  b_cnt;
  int  ar_cnt;
  int  r_cnt;

  always_ff @(posedge clk) begin
    if (rst) begin
      aw_cnt <= 0;
      w_cnt  <= 0;
      b_cnt  <= 0;
      ar_cnt <= 0;
      r_cnt  <= 0;
    end else begin
      aw_cnt <= aw_cnt + int'(aw_hs);
      w_cnt  <= w_cnt + int'(w_hs);
      b_cnt  <= b_cnt + int'(b_hs);
      ar_cnt <= ar_cnt + int'(ar_hs);
      r_cnt  <= r_cnt + int'(r_hs);
    end
  end

  function automatic int min2(int a, int b);
    return (a < b) ? a : b;
  endfunction

  omr_stream_chk #(
      .W  ($bits(awaddr)),
      .MSG("omr_axil_chk: AW valid dropped or address changed before awready")
  ) a_aw_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(awvalid),
      .ready(awready),
      .data (awaddr)
  );
  omr_stream_chk #(
      .W  ($bits({wdata, wstrb})),
      .MSG("omr_axil_chk: W valid dropped or data changed before wready")
  ) a_w_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(wvalid),
      .ready(wready),
      .data ({wdata, wstrb})
  );
  omr_stream_chk #(
      .W  ($bits(araddr)),
      .MSG("omr_axil_chk: AR valid dropped or address changed before arready")
  ) a_ar_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(arvalid),
      .ready(arready),
      .data (araddr)
  );
  omr_stream_chk #(
      .W  ($bits(bresp)),
      .MSG("omr_axil_chk: B valid dropped or response changed before bready")
  ) a_b_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(bvalid),
      .ready(bready),
      .data (bresp)
  );
  omr_stream_chk #(
      .W  ($bits({rdata, rresp})),
      .MSG("omr_axil_chk: R valid dropped or data changed before rready")
  ) a_r_hold (
      .clk  (clk),
      .rst  (rst),
      .valid(rvalid),
      .ready(rready),
      .data ({rdata, rresp})
  );
  a_b_accepted :
  assert property (@(posedge clk) disable iff (rst) bvalid |-> min2(aw_cnt, w_cnt) > b_cnt)
  else $error("omr_axil_chk: write response without an accepted, unanswered write");
  a_r_accepted :
  assert property (@(posedge clk) disable iff (rst) rvalid |-> ar_cnt > r_cnt)
  else $error("omr_axil_chk: read response without an accepted, unanswered read");
  a_known :
  assert property (@(posedge clk) disable iff (rst) !$isunknown(
      {awready, wready, bvalid, arready, rvalid}
  ))
  else $error("omr_axil_chk: unknown ready or valid from the block");
  a_resp_known :
  assert property (@(posedge clk) disable iff (rst) (bvalid |-> !$isunknown(
      bresp
  )) and(rvalid |-> !$isunknown(
      {rresp, rdata}
  )))
  else $error("omr_axil_chk: unknown response while valid");
endmodule

bind omr_enclosure_100g omr_axil_chk u_omr_axil_chk (
    .clk    (core_clk),
    .rst    (core_rst),
    .awaddr (s_axil_awaddr),
    .awvalid(s_axil_awvalid),
    .awready(s_axil_awready),
    .wdata  (s_axil_wdata),
    .wstrb  (s_axil_wstrb),
    .wvalid (s_axil_wvalid),
    .wready (s_axil_wready),
    .bresp  (s_axil_bresp),
    .bvalid (s_axil_bvalid),
    .bready (s_axil_bready),
    .araddr (s_axil_araddr),
    .arvalid(s_axil_arvalid),
    .arready(s_axil_arready),
    .rdata  (s_axil_rdata),
    .rresp  (s_axil_rresp),
    .rvalid (s_axil_rvalid),
    .rready (s_axil_rready)
);

bind omr_boot_25g omr_axil_chk u_omr_axil_chk (
    .clk    (core_clk),
    .rst    (core_rst),
    .awaddr (s_axil_awaddr),
    .awvalid(s_axil_awvalid),
    .awready(s_axil_awready),
    .wdata  (s_axil_wdata),
    .wstrb  (s_axil_wstrb),
    .wvalid (s_axil_wvalid),
    .wready (s_axil_wready),
    .bresp  (s_axil_bresp),
    .bvalid (s_axil_bvalid),
    .bready (s_axil_bready),
    .araddr (s_axil_araddr),
    .arvalid(s_axil_arvalid),
    .arready(s_axil_arready),
    .rdata  (s_axil_rdata),
    .rresp  (s_axil_rresp),
    .rvalid (s_axil_rvalid),
    .rready (s_axil_rready)
);
