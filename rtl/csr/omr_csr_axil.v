// omr_csr_axil: AXI4-Lite subordinate front end of the register block.
// Function: takes AW, W and AR independently (one-entry buffers each, so back-to-back
//   transactions are accepted while the previous one completes), and presents one access at a
//   time on the request port: a write once both its AW and W are held, a read once its AR is
//   held; reads and writes alternate when both wait.
// Request port: req_valid stays high with req_we/req_addr/req_wdata/req_wstrb stable until the
//   decoder pulses req_done with req_resp and req_rdata; the B or R response is then raised.
// Latency: a write reaches the request port in the cycle after its last address/data beat (the
//   access starts from the beat being taken, beside the buffer), a read one cycle later; a
//   response leaves one cycle after req_done. awready/wready/arready are registered buffer-empty
//   flags, so a new AW (W, AR) is taken in the cycle after the previous one left its buffer.
module omr_csr_axil #(
    parameter integer ADDR_W = 24
) (
    input  wire              clk,
    input  wire              rst,
    // AXI4-Lite subordinate
    input  wire [ADDR_W-1:0] s_axil_awaddr,
    input  wire [       2:0] s_axil_awprot,
    input  wire              s_axil_awvalid,
    output wire              s_axil_awready,
    input  wire [      31:0] s_axil_wdata,
    input  wire [       3:0] s_axil_wstrb,
    input  wire              s_axil_wvalid,
    output wire              s_axil_wready,
    output wire [       1:0] s_axil_bresp,
    output wire              s_axil_bvalid,
    input  wire              s_axil_bready,
    input  wire [ADDR_W-1:0] s_axil_araddr,
    input  wire [       2:0] s_axil_arprot,
    input  wire              s_axil_arvalid,
    output wire              s_axil_arready,
    output wire [      31:0] s_axil_rdata,
    output wire [       1:0] s_axil_rresp,
    output wire              s_axil_rvalid,
    input  wire              s_axil_rready,
    // One access at a time to the decoder
    output wire              req_valid,
    output wire              req_we,
    output wire [ADDR_W-1:0] req_addr,
    output wire [      31:0] req_wdata,
    output wire [       3:0] req_wstrb,
    input  wire              req_done,
    input  wire [       1:0] req_resp,
    input  wire [      31:0] req_rdata
);

  generate
    if (ADDR_W < 12) begin : g_bad_addr_w
      $error("omr_csr_axil: ADDR_W must be at least 12");
    end
  endgenerate

  // Request buffers
  reg               aw_full_reg;
  reg  [ADDR_W-1:0] aw_addr_reg;
  reg               w_full_reg;
  reg  [      31:0] w_data_reg;
  reg  [       3:0] w_strb_reg;
  reg               ar_full_reg;
  reg  [ADDR_W-1:0] ar_addr_reg;
  // Access in progress
  reg               busy_reg;
  reg               busy_we_reg;
  reg               last_we_reg;
  // Responses
  reg               b_valid_reg;
  reg  [       1:0] b_resp_reg;
  reg               r_valid_reg;
  reg  [       1:0] r_resp_reg;
  reg  [      31:0] r_data_reg;

  wire              aw_take = s_axil_awvalid && !aw_full_reg;
  wire              w_take = s_axil_wvalid && !w_full_reg;
  wire              ar_take = s_axil_arvalid && !ar_full_reg;

  // A write may start only when its B slot is free, a read when its R slot is free, so that a
  // completed access never has to wait for a response channel. A write starts in the cycle its
  // last beat is taken (the beat is written into its buffer at the same edge as the access
  // starts), so a doorbell reaches the decoder one cycle after its handshake.
  wire              aw_here = aw_full_reg || aw_take;
  wire              w_here = w_full_reg || w_take;
  wire              wr_ready = aw_here && w_here && !b_valid_reg;
  wire              rd_ready = ar_full_reg && !r_valid_reg;
  wire              start_wr = !busy_reg && wr_ready && (!rd_ready || !last_we_reg);
  wire              start_rd = !busy_reg && rd_ready && !start_wr;
  wire              done_wr = busy_reg && busy_we_reg && req_done;
  wire              done_rd = busy_reg && !busy_we_reg && req_done;

  always @(posedge clk) begin
    if (rst) begin
      aw_full_reg <= 1'b0;
      w_full_reg  <= 1'b0;
      ar_full_reg <= 1'b0;
    end else begin
      if (aw_take) aw_full_reg <= 1'b1;
      else if (done_wr) aw_full_reg <= 1'b0;
      if (w_take) w_full_reg <= 1'b1;
      else if (done_wr) w_full_reg <= 1'b0;
      if (ar_take) ar_full_reg <= 1'b1;
      else if (done_rd) ar_full_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (aw_take) aw_addr_reg <= s_axil_awaddr;
    if (w_take) begin
      w_data_reg <= s_axil_wdata;
      w_strb_reg <= s_axil_wstrb;
    end
    if (ar_take) ar_addr_reg <= s_axil_araddr;
  end

  always @(posedge clk) begin
    if (rst) begin
      busy_reg    <= 1'b0;
      busy_we_reg <= 1'b0;
      last_we_reg <= 1'b0;
    end else if (start_wr || start_rd) begin
      busy_reg    <= 1'b1;
      busy_we_reg <= start_wr;
      last_we_reg <= start_wr;
    end else if (req_done) begin
      busy_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      b_valid_reg <= 1'b0;
      r_valid_reg <= 1'b0;
    end else begin
      if (done_wr) b_valid_reg <= 1'b1;
      else if (s_axil_bready) b_valid_reg <= 1'b0;
      if (done_rd) r_valid_reg <= 1'b1;
      else if (s_axil_rready) r_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (done_wr) b_resp_reg <= req_resp;
    if (done_rd) begin
      r_resp_reg <= req_resp;
      r_data_reg <= req_rdata;
    end
  end

  assign s_axil_awready = !aw_full_reg;
  assign s_axil_wready  = !w_full_reg;
  assign s_axil_arready = !ar_full_reg;
  assign s_axil_bvalid  = b_valid_reg;
  assign s_axil_bresp   = b_resp_reg;
  assign s_axil_rvalid  = r_valid_reg;
  assign s_axil_rresp   = r_resp_reg;
  assign s_axil_rdata   = r_data_reg;

  assign req_valid      = busy_reg;
  assign req_we         = busy_we_reg;
  assign req_addr       = busy_we_reg ? aw_addr_reg : ar_addr_reg;
  assign req_wdata      = w_data_reg;
  assign req_wstrb      = w_strb_reg;

  // AxPROT is accepted and not used: every access has the same rights.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_prot = ^{s_axil_awprot, s_axil_arprot};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
