// omr_dma_rd_rob: AXI read data into the read reorder buffer (ROB).
// Function: each R beat is registered (R0), its ROB beat index found from the read ID's chunk
//   list and beat count, and written to one of two single-port banks (even/odd by beat index
//   bit 0 xor chunk bit 0, so one-beat bursts spread over both banks). Beat valid and error
//   bits (the error bit is the OR of rresp errors of the burst up to that beat) are flops read
//   by the drain. The drain reads one beat per cycle through rd_*; a read and a write to the
//   same bank in one cycle cannot both happen, so each bank has a small write queue: the read
//   wins unless that bank's queue holds two or more beats, then the write wins and rd_go is
//   low. rready is registered and falls before either queue could overflow.
// Latency: R handshake to beat valid two cycles without a bank conflict; rd_data one cycle
//   after rd_go; ev_burst_err in the cycle of the burst's last R handshake.
// Handshakes: AXI R valid/ready; rd_valid/rd_go (the read happens in a cycle with both);
//   idt_wr and id_free are strobes (the ID is released with the burst's last beat).
`include "omr_defs.vh"

module omr_dma_rd_rob #(
    parameter DATA_W     = 512,
    parameter AXI_ID_W   = 6,
    parameter AXI_RD_OUT = 64,
    parameter ROB_BYTES  = 16384
) (
    input  wire                                    clk,            // clock
    input  wire                                    rst,            // synchronous reset
    // AXI read data channel
    input  wire                                    m_axi_rvalid,   // beat valid
    output wire                                    m_axi_rready,   // beat taken (registered)
    input  wire [                    AXI_ID_W-1:0] m_axi_rid,      // read ID
    input  wire [                      DATA_W-1:0] m_axi_rdata,    // data
    input  wire [                             1:0] m_axi_rresp,    // response
    input  wire                                    m_axi_rlast,    // last beat of the burst
    // ID table write at issue
    input  wire                                    idt_wr_valid,   // write the ID's chunk list
    input  wire [          $clog2(AXI_RD_OUT)-1:0] idt_wr_id,      // read ID
    input  wire [     4*$clog2(ROB_BYTES/256)-1:0] idt_wr_chunks,  // chunk list of the burst
    // ID release
    output wire                                    id_free_valid,  // last beat of a burst seen
    output wire [          $clog2(AXI_RD_OUT)-1:0] id_free_idx,    // its read ID
    // drain read port
    input  wire                                    rd_valid,       // read request
    input  wire [$clog2(ROB_BYTES/(DATA_W/8))-1:0] rd_idx,         // ROB beat index
    output wire                                    rd_go,          // the read is done now
    output wire [                      DATA_W-1:0] rd_data,        // data, cycle after rd_go
    // beat state for the drain
    output wire [        ROB_BYTES/(DATA_W/8)-1:0] vbits,          // beat written, not read
    output wire [        ROB_BYTES/(DATA_W/8)-1:0] ebits,          // burst error up to the beat
    // events
    output wire                                    ev_burst_err    // a burst ended with an error
);

  localparam KEEP_W = DATA_W / 8;
  localparam CHUNK_BYTES = 256;
  localparam CB = CHUNK_BYTES / KEEP_W;
  localparam CBW = $clog2(CB);
  localparam ROB_CHUNKS = ROB_BYTES / CHUNK_BYTES;
  localparam CH_W = $clog2(ROB_CHUNKS);
  localparam CPB = `OMR_AXI_MAX_BURST_BYTES / CHUNK_BYTES;
  localparam MAX_BEATS = `OMR_AXI_MAX_BURST_BYTES / KEEP_W;
  localparam JB = $clog2(MAX_BEATS);
  localparam RID_W = $clog2(AXI_RD_OUT);
  localparam ROB_BEATS = ROB_BYTES / KEEP_W;
  localparam RB_W = $clog2(ROB_BEATS);
  // Queues and FIFOs above 512 bits sit in register-file macros (Architecture, Timing, Area).
  localparam FIFO_FLOP_MAX = 512;
  localparam WQ_D = 4;
  localparam WQ_C_W = $clog2(WQ_D + 1);
  localparam WQ_W = RB_W + 1 + DATA_W;

  generate
    if (CB < 2 || ROB_CHUNKS < 2 * CPB) begin : g_bad_sizes
      $error("omr_dma_rd_rob: need DATA_W <= 1024 and ROB_BYTES >= 2048");
    end
    if (AXI_RD_OUT < 2 || AXI_RD_OUT > (1 << AXI_ID_W)) begin : g_bad_rd_out
      $error("omr_dma_rd_rob: AXI_RD_OUT must be 2 to 2**AXI_ID_W");
    end
  endgenerate

  // ------------------------------------------------------------------------------------------
  // R0: registered R beat
  // ------------------------------------------------------------------------------------------
  reg               rready_reg;
  reg               rready_next;
  reg               r0_valid_reg;
  reg  [ RID_W-1:0] r0_id_reg;
  reg  [DATA_W-1:0] r0_data_reg;
  reg               r0_err_reg;
  reg               r0_last_reg;

  wire              r_hs;

  assign r_hs = m_axi_rvalid && rready_reg;

  always @(posedge clk) begin
    if (rst) begin
      r0_valid_reg <= 1'b0;
    end else begin
      r0_valid_reg <= r_hs;
    end
  end

  // IDs above AXI_RD_OUT - 1 are never issued, and EXOKAY (rresp[0]) is not an error.
  always @(posedge clk) begin
    if (r_hs) begin
      r0_id_reg   <= m_axi_rid[RID_W-1:0];
      r0_data_reg <= m_axi_rdata;
      r0_err_reg  <= m_axi_rresp[1];
      r0_last_reg <= m_axi_rlast;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Read ID table: chunk list, next beat, error so far
  // ------------------------------------------------------------------------------------------
  reg  [CPB*CH_W-1:0] idt_chunks_reg[0:AXI_RD_OUT-1];
  reg  [      JB-1:0] idt_cnt_reg   [0:AXI_RD_OUT-1];
  reg                 idt_err_reg   [0:AXI_RD_OUT-1];

  wire [CPB*CH_W-1:0] r0_chunks;
  wire [      JB-1:0] r0_cnt;
  wire [    CH_W-1:0] r0_chunk;
  wire [    RB_W-1:0] r0_idx;
  wire                r0_eacc;
  wire                r0_bank;

  assign r0_chunks = idt_chunks_reg[r0_id_reg];
  assign r0_cnt    = idt_cnt_reg[r0_id_reg];
  assign r0_chunk  = r0_chunks[CH_W*r0_cnt[JB-1:CBW]+:CH_W];
  assign r0_idx    = {r0_chunk, r0_cnt[CBW-1:0]};
  assign r0_eacc   = idt_err_reg[r0_id_reg] || r0_err_reg;
  assign r0_bank   = r0_idx[0] ^ r0_idx[CBW];

  // An ID is written at issue only while it is free, so an issue and a beat never address the
  // same entry in one cycle.
  always @(posedge clk) begin
    if (idt_wr_valid) begin
      idt_chunks_reg[idt_wr_id] <= idt_wr_chunks;
    end
  end

  always @(posedge clk) begin
    if (r0_valid_reg) begin
      idt_cnt_reg[r0_id_reg] <= r0_cnt + 1'b1;
      idt_err_reg[r0_id_reg] <= r0_eacc;
    end
    if (idt_wr_valid) begin
      idt_cnt_reg[idt_wr_id] <= {JB{1'b0}};
      idt_err_reg[idt_wr_id] <= 1'b0;
    end
  end

  assign id_free_valid = r0_valid_reg && r0_last_reg;
  assign id_free_idx   = r0_id_reg;

  // The error event is taken from the last beat's handshake itself, so that the registered
  // event pulse follows the handshake by one cycle. The burst's error so far is the table's,
  // plus the beat in R0 if it has the same ID (its table write lands at the end of this cycle).
  wire [RID_W-1:0] rp_id;
  wire             rp_err_before;

  assign rp_id         = m_axi_rid[RID_W-1:0];
  assign rp_err_before = idt_err_reg[rp_id] || (r0_valid_reg && (r0_id_reg == rp_id) && r0_eacc);
  assign ev_burst_err  = r_hs && m_axi_rlast && (m_axi_rresp[1] || rp_err_before);

  // ------------------------------------------------------------------------------------------
  // Banks with write queues
  // ------------------------------------------------------------------------------------------
  wire              rd_bank;
  wire [       1:0] bank_busy;
  reg               rd_bank_q_reg;
  wire [DATA_W-1:0] bank_rdata    [0:1];
  wire [       1:0] wr_do;
  wire [  RB_W-1:0] wr_idx        [0:1];
  wire [       1:0] wr_err;
  wire [WQ_C_W-1:0] wq_cnt_next   [0:1];

  assign rd_bank = rd_idx[0] ^ rd_idx[CBW];
  assign rd_go   = rd_valid && !bank_busy[rd_bank];

  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_bank
      wire              fh_valid;
      wire [  WQ_W-1:0] fh_data;
      wire [WQ_C_W-1:0] fq_count;
      wire              fq_ready;
      wire              r0_here;
      wire              read_here;
      wire              direct;
      wire              pop;
      wire              push;
      wire [  WQ_W-1:0] wsel;

      assign r0_here = r0_valid_reg && (r0_bank == b);
      // Two queued beats: the write takes the bank, a read there waits.
      assign bank_busy[b] = (fq_count >= 2);
      assign read_here = rd_go && (rd_bank == b);
      assign wr_do[b] = !read_here && (fh_valid || r0_here);
      assign direct = wr_do[b] && !fh_valid;
      assign pop = wr_do[b] && fh_valid;
      assign push = r0_here && !direct;
      assign wsel = fh_valid ? fh_data : {r0_idx, r0_eacc, r0_data_reg};
      assign wr_idx[b] = wsel[WQ_W-1-:RB_W];
      assign wr_err[b] = wsel[DATA_W];
      assign wq_cnt_next[b] = fq_count + {{(WQ_C_W - 1) {1'b0}}, push} -
          {{(WQ_C_W - 1) {1'b0}}, pop};

      omr_ram_fifo #(
          .WIDTH        (WQ_W),
          .DEPTH        (WQ_D),
          .RAM_HOLD     (0),
          .SYNC_TIMING  (1),
          .FLOP_MAX_BITS(FIFO_FLOP_MAX)
      ) u_wq (
          .clk    (clk),
          .rst    (rst),
          .s_valid(push),
          .s_ready(fq_ready),
          .s_data ({r0_idx, r0_eacc, r0_data_reg}),
          .m_valid(fh_valid),
          .m_ready(pop),
          .m_data (fh_data),
          .count  (fq_count)
      );

      omr_ram_1rw #(
          .WIDTH(DATA_W),
          .DEPTH(ROB_BEATS / 2),
          .LANES(1)
      ) u_ram (
          .clk  (clk),
          .en   (read_here || wr_do[b]),
          .we   (wr_do[b]),
          .wmask(1'b1),
          .addr (wr_do[b] ? wr_idx[b][RB_W-1:1] : rd_idx[RB_W-1:1]),
          .wdata(wsel[DATA_W-1:0]),
          .rdata(bank_rdata[b])
      );

      // rready guarantees space; the checker asserts fq_ready on every push.
      // verilator lint_off UNUSEDSIGNAL
      wire unused_ready = fq_ready;
      // verilator lint_on UNUSEDSIGNAL
    end
  endgenerate

  // rready for the next cycle: a beat taken now is pushed at the end of the next cycle, and
  // one taken in the next cycle at the end of the cycle after, so two beats may still land on
  // one bank's queue after this cycle's counts.
  always @* begin
    rready_next = ({1'b0, wq_cnt_next[0]} + {{WQ_C_W{1'b0}}, r_hs} + 1'b1 <= WQ_D) &&
        ({1'b0, wq_cnt_next[1]} + {{WQ_C_W{1'b0}}, r_hs} + 1'b1 <= WQ_D);
  end

  always @(posedge clk) begin
    if (rst) begin
      rready_reg <= 1'b0;
    end else begin
      rready_reg <= rready_next;
    end
  end

  always @(posedge clk) begin
    if (rd_go) begin
      rd_bank_q_reg <= rd_bank;
    end
  end

  assign rd_data = rd_bank_q_reg ? bank_rdata[1] : bank_rdata[0];

  // ------------------------------------------------------------------------------------------
  // Beat valid and error bits
  // ------------------------------------------------------------------------------------------
  reg [ROB_BEATS-1:0] vbits_reg;
  reg [ROB_BEATS-1:0] vbits_next;
  reg [ROB_BEATS-1:0] ebits_reg;

  // A beat is cleared when the drain reads it; it is set again only after its chunk has been
  // released and reallocated, so a set and a clear never meet on one beat.
  always @* begin
    vbits_next = vbits_reg;
    if (rd_go) begin
      vbits_next[rd_idx] = 1'b0;
    end
    if (wr_do[0]) begin
      vbits_next[wr_idx[0]] = 1'b1;
    end
    if (wr_do[1]) begin
      vbits_next[wr_idx[1]] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      vbits_reg <= {ROB_BEATS{1'b0}};
    end else begin
      vbits_reg <= vbits_next;
    end
  end

  always @(posedge clk) begin
    if (wr_do[0]) begin
      ebits_reg[wr_idx[0]] <= wr_err[0];
    end
    if (wr_do[1]) begin
      ebits_reg[wr_idx[1]] <= wr_err[1];
    end
  end

  assign vbits        = vbits_reg;
  assign ebits        = ebits_reg;
  assign m_axi_rready = rready_reg;

  generate
    if (AXI_ID_W > RID_W) begin : g_rid_hi
      // IDs at or above AXI_RD_OUT are never issued.
      // verilator lint_off UNUSEDSIGNAL
      wire unused_rid = |m_axi_rid[AXI_ID_W-1:RID_W];
      // verilator lint_on UNUSEDSIGNAL
    end
  endgenerate

  // EXOKAY is not requested and counts as OKAY.
  // verilator lint_off UNUSEDSIGNAL
  wire unused_resp = m_axi_rresp[0];
  // verilator lint_on UNUSEDSIGNAL

endmodule
