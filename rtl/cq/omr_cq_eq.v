// omr_cq_eq: async event queue. Takes events from the error controller (QP error, QP broken),
//   from the CQ table (CQ overflow) and from failed CQE writes (CQ write error), one per cycle
//   in that priority, and writes each as a 16-byte entry into the event ring in DRAM: type in
//   byte 0, syndrome in byte 1, queue or CQ number in bytes 4..7, the phase bit (1 on the first
//   pass, flipped on every wrap) in bit 7 of byte 15.
// Space: the ring has room while PI - CI < 2^log and it is enabled. An event that finds no room
//   is dropped, the sticky overflow status is set, and the next entry written is an event-ring
//   overflow event (type OMR_AEV_EQ_OVERFLOW) ahead of the next event.
// Latency: an event is on the write request register the cycle after it is taken.
// Handshakes: s_qe, s_ov, s_ce valid/ready; m_ew valid/ready from a register.
`include "omr_defs.vh"

module omr_cq_eq (
    input  wire                   clk,          // clock
    input  wire                   rst,          // synchronous reset, active high
    // event ring registers
    input  wire [`OMR_ADDR_W-1:0] eq_base,      // ring base (16-byte aligned)
    input  wire [            4:0] eq_log,       // ring size log (entries)
    input  wire [            2:0] eq_vec,       // interrupt vector
    input  wire                   eq_en,        // ring enabled
    input  wire [           15:0] eq_ci,        // consumer index (firmware)
    input  wire                   eq_pi_we,     // firmware writes the producer index
    input  wire [           15:0] eq_pi_wdata,  // its value
    output wire [           15:0] eq_pi,        // producer index
    input  wire                   eq_ovf_clr,   // clear the overflow status
    output wire                   eq_ovf,       // an event was dropped (sticky)
    // events from the error controller
    input  wire                   s_qe_valid,   // event offered
    output wire                   s_qe_ready,   // taken
    input  wire [            7:0] s_qe_type,    // OMR_AEV_*
    input  wire [            7:0] s_qe_syn,     // syndrome
    input  wire [           31:0] s_qe_id,      // queue number
    // CQ overflow events from the table
    input  wire                   s_ov_valid,   // event offered
    output wire                   s_ov_ready,   // taken
    input  wire [ `OMR_CQN_W-1:0] s_ov_cqn,     // CQ
    // CQ write error events
    input  wire                   s_ce_valid,   // event offered
    output wire                   s_ce_ready,   // taken
    input  wire [ `OMR_CQN_W-1:0] s_ce_cqn,     // CQ
    // entry writes
    output wire                   m_ew_valid,   // write offered
    input  wire                   m_ew_ready,   // taken
    output wire [`OMR_ADDR_W-1:0] m_ew_addr,    // entry address
    output wire [          127:0] m_ew_data,    // entry
    output wire [            2:0] m_ew_vec,     // vector to fire on completion
    // events
    output wire                   ev_posted,    // an entry was queued for writing
    output wire                   ev_dropped    // an event was dropped: no room
);

  reg                    ew_v_reg;
  reg  [`OMR_ADDR_W-1:0] ew_addr_reg;
  reg  [          127:0] ew_data_reg;
  reg  [           15:0] pi_reg;
  reg                    ovf_pend_reg;
  reg                    ovf_reg;

  wire [            3:0] log_c = (eq_log > 5'd15) ? 4'd15 : eq_log[3:0];
  wire [           16:0] size = 17'd1 << log_c;
  wire [           15:0] used = pi_reg - eq_ci;
  wire                   room = eq_en && ({1'b0, used} < size);
  wire [           15:0] idx = pi_reg & (size[15:0] - 16'd1);
  wire                   phase = !pi_reg[log_c];
  wire                   slot = !ew_v_reg || m_ew_ready;
  wire                   any_src = s_qe_valid || s_ov_valid || s_ce_valid;
  // The pending overflow entry goes first once there is room.
  wire                   put_ovf = slot && room && ovf_pend_reg;
  wire                   take = slot && any_src && !put_ovf;
  wire                   put = put_ovf || (take && room);
  wire                   drop = take && !room;

  reg  [            7:0] e_type;
  reg  [            7:0] e_syn;
  reg  [           31:0] e_id;

  assign s_qe_ready = take && s_qe_valid;
  assign s_ov_ready = take && !s_qe_valid && s_ov_valid;
  assign s_ce_ready = take && !s_qe_valid && !s_ov_valid;

  always @* begin
    if (put_ovf) begin
      e_type = `OMR_AEV_EQ_OVERFLOW;
      e_syn  = `OMR_ERR_NONE;
      e_id   = 32'd0;
    end else if (s_qe_valid) begin
      e_type = s_qe_type;
      e_syn  = s_qe_syn;
      e_id   = s_qe_id;
    end else if (s_ov_valid) begin
      e_type = `OMR_AEV_CQ_ERROR;
      e_syn  = `OMR_ERR_CQ_OVERFLOW;
      e_id   = {16'd0, s_ov_cqn};
    end else begin
      e_type = `OMR_AEV_CQ_ERROR;
      e_syn  = `OMR_ERR_CQ_WRITE;
      e_id   = {16'd0, s_ce_cqn};
    end
  end

  reg [127:0] entry;
  always @* begin
    entry                          = 128'd0;
    entry[8*`OMR_AEV_TYPE+:8]      = e_type;
    entry[8*`OMR_AEV_SYN+:8]       = e_syn;
    entry[8*`OMR_AEV_ID+:32]       = e_id;
    entry[8*`OMR_AEV_PHASE_BYTE+7] = phase;
  end

  always @(posedge clk) begin
    if (rst) begin
      ew_v_reg     <= 1'b0;
      pi_reg       <= 16'd0;
      ovf_pend_reg <= 1'b0;
      ovf_reg      <= 1'b0;
    end else begin
      if (slot) begin
        ew_v_reg <= put;
      end
      if (eq_pi_we) begin
        pi_reg <= eq_pi_wdata;
      end else if (put) begin
        pi_reg <= pi_reg + 16'd1;
      end
      if (drop) begin
        ovf_pend_reg <= 1'b1;
      end else if (put_ovf) begin
        ovf_pend_reg <= 1'b0;
      end
      if (drop) begin
        ovf_reg <= 1'b1;
      end else if (eq_ovf_clr) begin
        ovf_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (put) begin
      ew_addr_reg <= eq_base + {28'd0, idx, 4'd0};
      ew_data_reg <= entry;
    end
  end

  assign m_ew_valid = ew_v_reg;
  assign m_ew_addr  = ew_addr_reg;
  assign m_ew_data  = ew_data_reg;
  assign m_ew_vec   = eq_vec;
  assign eq_pi      = pi_reg;
  assign eq_ovf     = ovf_reg;
  assign ev_posted  = put;
  assign ev_dropped = drop;

endmodule
