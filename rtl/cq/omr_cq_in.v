// omr_cq_in: completion unit input. Three CQE request ports (segmenter, responder, requester
//   retransmission) are merged round-robin into one FIFO; its head is held until its scatter
//   sequence number has retired, then offered to the CQ table.
// Ordering: one global order for every CQ. A request waiting for its scatter holds all later
//   requests, so CQEs of one CQ keep their request order whatever queue they come from, which
//   is what the ordering rule requires; requests for other CQs wait too. This costs latency,
//   not throughput: sequence numbers enter the FIFO almost in retirement order (the responder's
//   are increasing, flush and requester CQEs carry none), so when the head retires the entries
//   behind it have mostly retired as well. Deadlock is impossible: the retirement pointer
//   advances on write responses of the scatter client, which never wait for a CQE.
// Retirement: SEQ has retired when it is before scat_retire in 16-bit serial arithmetic
//   ((scat_retire - SEQ) mod 2^16 in 1 .. 2^15 - 1).
// Latency: a request is at the FIFO head one cycle after it is taken (bypass) and is offered
//   from a register one cycle after that if its scatter has retired.
// Handshakes: s_cqe_* valid/ready (one port granted per cycle); m_req valid/ready.
`include "omr_defs.vh"

module omr_cq_in #(
    parameter integer CQF_D = 64
) (
    input  wire                       clk,               // clock
    input  wire                       rst,               // synchronous reset, active high
    // CQE request ports
    input  wire                       s_cqe_seg_valid,   // segmenter request offered
    output wire                       s_cqe_seg_ready,   // taken
    input  wire [     `OMR_CQR_W-1:0] s_cqe_seg_desc,    // CQE request
    input  wire                       s_cqe_resp_valid,  // responder request offered
    output wire                       s_cqe_resp_ready,  // taken
    input  wire [     `OMR_CQR_W-1:0] s_cqe_resp_desc,   // CQE request
    input  wire                       s_cqe_retx_valid,  // requester retransmission request offered
    output wire                       s_cqe_retx_ready,  // taken
    input  wire [     `OMR_CQR_W-1:0] s_cqe_retx_desc,   // CQE request
    // scatter retirement pointer from the DMA engine
    input  wire [     `OMR_SEQ_W-1:0] scat_retire,       // scatters before this value are done
    // request to the CQ table
    output wire                       m_req_valid,       // request offered
    input  wire                       m_req_ready,       // taken
    output wire [     `OMR_CQR_W-1:0] m_req_desc,        // CQE request
    // status and events
    output wire [$clog2(CQF_D+1)-1:0] fifo_count,        // requests held
    output wire                       ev_wait,           // a request starts waiting for its scatter
    output wire                       ev_wait_cycle      // the head waits this cycle
);

  // Used bits of the CQE request bus: CQN .. SEQ_VALID.
  localparam integer RQ_W = `OMR_CQR_SEQ_VALID + 1;

  generate
    if (CQF_D < 4) begin : g_bad_depth
      $error("omr_cq_in: CQF_D must be at least 4");
    end
  endgenerate

  wire [     2:0] req;
  wire [     2:0] grant;
  wire [     1:0] grant_idx;
  wire            fifo_s_ready;
  wire            fifo_s_valid;
  reg  [RQ_W-1:0] fifo_s_data;
  wire            fifo_m_valid;
  wire [RQ_W-1:0] fifo_m_data;
  wire            fifo_m_ready;

  assign req          = {s_cqe_retx_valid, s_cqe_resp_valid, s_cqe_seg_valid};
  assign fifo_s_valid = |req;

  omr_rr_arb #(
      .N(3)
  ) u_arb (
      .clk      (clk),
      .rst      (rst),
      .req      (req),
      .grant    (grant),
      .grant_idx(grant_idx),
      .accept   (fifo_s_valid && fifo_s_ready)
  );

  assign s_cqe_seg_ready  = fifo_s_ready && grant[0];
  assign s_cqe_resp_ready = fifo_s_ready && grant[1];
  assign s_cqe_retx_ready = fifo_s_ready && grant[2];

  always @* begin
    case (grant_idx)
      2'd1: fifo_s_data = s_cqe_resp_desc[RQ_W-1:0];
      2'd2: fifo_s_data = s_cqe_retx_desc[RQ_W-1:0];
      default: fifo_s_data = s_cqe_seg_desc[RQ_W-1:0];
    endcase
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Bits above SEQ_VALID are reserved in the CQE request bus.
  wire unused_desc;
  assign unused_desc = &{1'b0, s_cqe_seg_desc, s_cqe_resp_desc, s_cqe_retx_desc};
  /* verilator lint_on UNUSEDSIGNAL */

  omr_ram_fifo #(
      .WIDTH(RQ_W),
      .DEPTH(CQF_D)
  ) u_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(fifo_s_valid),
      .s_ready(fifo_s_ready),
      .s_data (fifo_s_data),
      .m_valid(fifo_m_valid),
      .m_ready(fifo_m_ready),
      .m_data (fifo_m_data),
      .count  (fifo_count)
  );

  // ------------------------------------------------------------------------------------------
  // Hold stage: the FIFO head moves into an output register once its scatter has retired.
  // The compare uses the registered retirement pointer and the FIFO's registered head.
  // ------------------------------------------------------------------------------------------
  reg [`OMR_SEQ_W-1:0] retire_reg;
  reg out_valid_reg;
  reg [RQ_W-1:0] out_data_reg;
  reg waited_reg;
  wire [`OMR_SEQ_W-1:0] head_seq = fifo_m_data[`OMR_CQR_SEQ+:`OMR_SEQ_W];
  wire head_sv = fifo_m_data[`OMR_CQR_SEQ_VALID];
  wire [`OMR_SEQ_W-1:0] seq_diff = retire_reg - head_seq;
  wire head_done = !head_sv || ((seq_diff != {`OMR_SEQ_W{1'b0}}) && !seq_diff[`OMR_SEQ_W-1]);
  wire out_load = !out_valid_reg || m_req_ready;

  assign fifo_m_ready = fifo_m_valid && head_done && out_load;

  always @(posedge clk) begin
    if (rst) begin
      retire_reg    <= {`OMR_SEQ_W{1'b0}};
      out_valid_reg <= 1'b0;
      waited_reg    <= 1'b0;
    end else begin
      retire_reg <= scat_retire;
      if (out_load) begin
        out_valid_reg <= fifo_m_valid && head_done;
      end
      if (fifo_m_ready) begin
        waited_reg <= 1'b0;
      end else if (fifo_m_valid && !head_done) begin
        waited_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (fifo_m_ready) begin
      out_data_reg <= fifo_m_data;
    end
  end

  assign m_req_valid   = out_valid_reg;
  assign m_req_desc    = {{(`OMR_CQR_W - RQ_W) {1'b0}}, out_data_reg};
  assign ev_wait       = fifo_m_valid && !head_done && !waited_reg;
  assign ev_wait_cycle = fifo_m_valid && !head_done;

endmodule
