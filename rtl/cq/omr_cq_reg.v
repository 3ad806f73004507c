// omr_cq_reg: completion unit register block (offsets in the 4 KB block of the unit).
//   CQ commands through staging registers (CQ_NUM, CQ_BASE, CQ_CFG, CQ_PI, CQ_CI) and CQ_CMD:
//   CREATE writes the whole table entry (not armed, no error), READ loads the staging
//   registers from the entry, DESTROY clears its enable. Per-vector moderation VEC_CNT and
//   VEC_TMR; the event ring EQ_BASE, EQ_CFG, EQ_PI, EQ_CI, EQ_STATUS; STATUS.
// Latency: a register access is answered in the next cycle; a CQ_CMD write when the table
//   has executed it (a few cycles: the table serves commands before CQE reads).
// Handshakes: register bus (one access at a time, s_reg_valid a pulse, m_reg_ack a pulse);
//   the table command is held until cmd_done.
`include "omr_defs.vh"

module omr_cq_reg (
    input  wire                       clk,          // clock
    input  wire                       rst,          // synchronous reset, active high
    // register bus
    input  wire                       s_reg_valid,  // access (pulse)
    input  wire                       s_reg_we,     // write
    input  wire [`OMR_RB_BLOCK_W-1:0] s_reg_addr,   // byte offset in the block
    input  wire [               31:0] s_reg_wdata,  // write data
    input  wire [                3:0] s_reg_wstrb,  // write byte strobes
    output wire                       m_reg_ack,    // answered (pulse)
    output wire [               31:0] m_reg_rdata,  // read data
    output wire                       m_reg_err,    // undefined address
    // CQ table command
    output wire                       cmd_valid,    // command, held until cmd_done
    output wire                       cmd_we,       // write lanes
    output wire [     `OMR_CQN_W-1:0] cmd_cqn,      // CQ
    output wire [              127:0] cmd_wdata,    // entry
    output wire [               15:0] cmd_wmask,    // byte lanes
    input  wire                       cmd_done,     // executed
    input  wire [              127:0] cmd_rdata,    // entry read
    // moderation
    output wire [16*`OMR_NUM_VEC-1:0] vec_cnt_thr,  // VEC_CNT per vector
    output wire [16*`OMR_NUM_VEC-1:0] vec_tmr_thr,  // VEC_TMR per vector
    // event ring
    output wire [    `OMR_ADDR_W-1:0] eq_base,      // base
    output wire [                4:0] eq_log,       // size log
    output wire [                2:0] eq_vec,       // vector
    output wire                       eq_en,        // enabled
    output wire [               15:0] eq_ci,        // consumer index
    output wire                       eq_pi_we,     // producer index written
    output wire [               15:0] eq_pi_wdata,  // its value
    input  wire [               15:0] eq_pi,        // producer index
    output wire                       eq_ovf_clr,   // clear the overflow status
    input  wire                       eq_ovf,       // overflow status
    input  wire                       eq_werr,      // an entry write failed (pulse)
    // status
    input  wire                       init_done,    // table sweep finished
    input  wire                       err_busy,     // error controller busy
    input  wire [                7:0] cqe_count     // CQE requests held
);

  // Register offsets
  localparam [11:0] R_CQ_CMD = 12'h000;
  localparam [11:0] R_CQ_NUM = 12'h004;
  localparam [11:0] R_CQ_BASE_LO = 12'h008;
  localparam [11:0] R_CQ_BASE_HI = 12'h00C;
  localparam [11:0] R_CQ_CFG = 12'h010;
  localparam [11:0] R_CQ_PI = 12'h014;
  localparam [11:0] R_CQ_CI = 12'h018;
  localparam [11:0] R_VEC_BASE = 12'h040;  // VEC_CNT[v] at +8v, VEC_TMR[v] at +8v+4
  localparam [11:0] R_EQ_BASE_LO = 12'h080;
  localparam [11:0] R_EQ_BASE_HI = 12'h084;
  localparam [11:0] R_EQ_CFG = 12'h088;
  localparam [11:0] R_EQ_PI = 12'h08C;
  localparam [11:0] R_EQ_CI = 12'h090;
  localparam [11:0] R_EQ_STATUS = 12'h094;
  localparam [11:0] R_STATUS = 12'h0A0;
  // CQ commands
  localparam [1:0] C_CREATE = 2'd1;
  localparam [1:0] C_READ = 2'd2;
  localparam [1:0] C_DESTROY = 2'd3;
  localparam integer NV = `OMR_NUM_VEC;

  reg [`OMR_CQN_W-1:0] cq_num_reg;
  reg [47:0] cq_base_reg;
  reg [4:0] cq_log_reg;
  reg [2:0] cq_vec_reg;
  reg cq_en_reg;
  reg cq_armed_reg;
  reg cq_err_reg;
  reg [15:0] cq_pi_reg;
  reg [15:0] cq_ci_reg;
  reg [15:0] vcnt_reg[0:NV-1];
  reg [15:0] vtmr_reg[0:NV-1];
  reg [47:0] eq_base_reg;
  reg [4:0] eq_log_reg;
  reg [2:0] eq_vec_reg;
  reg eq_en_reg;
  reg [15:0] eq_ci_reg;
  reg eq_werr_reg;
  reg cmd_v_reg;
  reg [1:0] cmd_op_reg;
  reg ack_reg;
  reg err_reg;
  reg [31:0] rdata_reg;
  integer v0;

  wire wr = s_reg_valid && s_reg_we;
  wire [11:0] a = s_reg_addr;
  wire is_vec = (a >= R_VEC_BASE) && (a < R_VEC_BASE + 12'd64);
  wire [2:0] vsel = a[5:3];
  wire vtmr = a[2];
  wire                  known = (a == R_CQ_CMD) || (a == R_CQ_NUM) || (a == R_CQ_BASE_LO) ||
      (a == R_CQ_BASE_HI) || (a == R_CQ_CFG) || (a == R_CQ_PI) || (a == R_CQ_CI) || is_vec ||
      (a == R_EQ_BASE_LO) || (a == R_EQ_BASE_HI) || (a == R_EQ_CFG) || (a == R_EQ_PI) ||
      (a == R_EQ_CI) || (a == R_EQ_STATUS) || (a == R_STATUS);
  // A write merges its strobed bytes into the addressed register's value as it reads back;
  // CQ_CMD reads as zero, so a command needs byte 0 strobed. EQ_STATUS bits are write-1-to-clear
  // and clear only in strobed bytes.
  wire [31:0] wr_word;
  wire [1:0] w1c_word = s_reg_wdata[1:0] & {2{s_reg_wstrb[0]}};
  wire cmd_wr = wr && (a == R_CQ_CMD) && (wr_word[1:0] != 2'd0);

  // ------------------------------------------------------------------------------------------
  // Writes
  // ------------------------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      cq_num_reg   <= {`OMR_CQN_W{1'b0}};
      cq_base_reg  <= 48'd0;
      cq_log_reg   <= 5'd0;
      cq_vec_reg   <= 3'd0;
      cq_en_reg    <= 1'b0;
      cq_armed_reg <= 1'b0;
      cq_err_reg   <= 1'b0;
      cq_pi_reg    <= 16'd0;
      cq_ci_reg    <= 16'd0;
      eq_base_reg  <= 48'd0;
      eq_log_reg   <= 5'd0;
      eq_vec_reg   <= 3'd0;
      eq_en_reg    <= 1'b0;
      eq_ci_reg    <= 16'd0;
      for (v0 = 0; v0 < NV; v0 = v0 + 1) begin
        vcnt_reg[v0] <= 16'd1;
        vtmr_reg[v0] <= 16'd0;
      end
    end else if (wr) begin
      case (a)
        R_CQ_NUM:     cq_num_reg <= wr_word[15:0];
        R_CQ_BASE_LO: cq_base_reg[31:0] <= wr_word;
        R_CQ_BASE_HI: cq_base_reg[47:32] <= wr_word[15:0];
        R_CQ_CFG: begin
          cq_log_reg <= wr_word[4:0];
          cq_vec_reg <= wr_word[10:8];
          cq_en_reg  <= wr_word[16];
        end
        R_CQ_PI:      cq_pi_reg <= wr_word[15:0];
        R_CQ_CI:      cq_ci_reg <= wr_word[15:0];
        R_EQ_BASE_LO: eq_base_reg[31:0] <= wr_word;
        R_EQ_BASE_HI: eq_base_reg[47:32] <= wr_word[15:0];
        R_EQ_CFG: begin
          eq_log_reg <= wr_word[4:0];
          eq_vec_reg <= wr_word[10:8];
          eq_en_reg  <= wr_word[16];
        end
        R_EQ_CI:      eq_ci_reg <= wr_word[15:0];
        default: begin
          if (is_vec) begin
            if (vtmr) begin
              vtmr_reg[vsel] <= wr_word[15:0];
            end else begin
              vcnt_reg[vsel] <= wr_word[15:0];
            end
          end
        end
      endcase
    end else if (cmd_done && cmd_op_reg == C_READ) begin
      cq_pi_reg    <= cmd_rdata[0+:16];
      cq_ci_reg    <= cmd_rdata[16+:16];
      cq_en_reg    <= cmd_rdata[39];
      cq_vec_reg   <= cmd_rdata[32+:3];
      cq_log_reg   <= cmd_rdata[40+:5];
      cq_armed_reg <= cmd_rdata[48];
      cq_err_reg   <= cmd_rdata[56];
      cq_base_reg  <= cmd_rdata[80+:48];
    end
  end

  // Event ring write error: sticky, write 1 to EQ_STATUS bit 1 to clear.
  always @(posedge clk) begin
    if (rst) begin
      eq_werr_reg <= 1'b0;
    end else if (eq_werr) begin
      eq_werr_reg <= 1'b1;
    end else if (wr && a == R_EQ_STATUS && w1c_word[1]) begin
      eq_werr_reg <= 1'b0;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Table command
  // ------------------------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      cmd_v_reg  <= 1'b0;
      cmd_op_reg <= 2'd0;
    end else if (cmd_wr) begin
      cmd_v_reg  <= 1'b1;
      cmd_op_reg <= wr_word[1:0];
    end else if (cmd_done) begin
      cmd_v_reg <= 1'b0;
    end
  end

  reg [127:0] cw;
  reg [ 15:0] cm;
  always @* begin
    cw         = 128'd0;
    cw[0+:16]  = cq_pi_reg;
    cw[16+:16] = cq_ci_reg;
    cw[39]     = (cmd_op_reg == C_CREATE) && cq_en_reg;
    cw[32+:3]  = cq_vec_reg;
    cw[40+:5]  = cq_log_reg;
    cw[80+:48] = cq_base_reg;
    cm         = (cmd_op_reg == C_DESTROY) ? 16'h0010 : 16'hFFFF;
  end

  assign cmd_valid = cmd_v_reg;
  assign cmd_we    = (cmd_op_reg != C_READ);
  assign cmd_cqn   = cq_num_reg;
  assign cmd_wdata = cw;
  assign cmd_wmask = cm;

  // ------------------------------------------------------------------------------------------
  // Reads and answers
  // ------------------------------------------------------------------------------------------
  reg [31:0] rd;
  always @* begin
    rd = 32'd0;
    case (a)
      R_CQ_NUM: rd = {16'd0, cq_num_reg};
      R_CQ_BASE_LO: rd = cq_base_reg[31:0];
      R_CQ_BASE_HI: rd = {16'd0, cq_base_reg[47:32]};
      R_CQ_CFG:
      rd = {13'd0, cq_err_reg, cq_armed_reg, cq_en_reg, 5'd0, cq_vec_reg, 3'd0, cq_log_reg};
      R_CQ_PI: rd = {16'd0, cq_pi_reg};
      R_CQ_CI: rd = {16'd0, cq_ci_reg};
      R_EQ_BASE_LO: rd = eq_base_reg[31:0];
      R_EQ_BASE_HI: rd = {16'd0, eq_base_reg[47:32]};
      R_EQ_CFG: rd = {15'd0, eq_en_reg, 5'd0, eq_vec_reg, 3'd0, eq_log_reg};
      R_EQ_PI: rd = {16'd0, eq_pi};
      R_EQ_CI: rd = {16'd0, eq_ci_reg};
      R_EQ_STATUS: rd = {30'd0, eq_werr_reg, eq_ovf};
      R_STATUS: rd = {8'd0, cqe_count, 14'd0, err_busy, init_done};
      default: begin
        if (is_vec) begin
          rd = {16'd0, vtmr ? vtmr_reg[vsel] : vcnt_reg[vsel]};
        end
      end
    endcase
  end

  assign wr_word = `OMR_WMERGE(rd, s_reg_wdata, s_reg_wstrb);

  // A CQ_CMD write is answered when the table has done it; everything else next cycle.
  always @(posedge clk) begin
    if (rst) begin
      ack_reg <= 1'b0;
      err_reg <= 1'b0;
    end else begin
      ack_reg <= (s_reg_valid && !cmd_wr) || (cmd_v_reg && cmd_done);
      err_reg <= s_reg_valid && !known;
    end
  end

  always @(posedge clk) begin
    if (s_reg_valid) begin
      rdata_reg <= (s_reg_we || !known) ? 32'd0 : rd;
    end
  end

  genvar gv;
  generate
    for (gv = 0; gv < NV; gv = gv + 1) begin : g_vec
      assign vec_cnt_thr[16*gv+:16] = vcnt_reg[gv];
      assign vec_tmr_thr[16*gv+:16] = vtmr_reg[gv];
    end
  endgenerate

  /* verilator lint_off UNUSEDSIGNAL */
  // Entry bytes 6 (counted bit), 8..9 (epoch) and reserved bits are not shown.
  wire unused_rdata;
  assign unused_rdata = &{1'b0, cmd_rdata};
  /* verilator lint_on UNUSEDSIGNAL */

  assign m_reg_ack    = ack_reg;
  assign m_reg_rdata  = rdata_reg;
  assign m_reg_err    = err_reg;
  assign eq_base      = eq_base_reg;
  assign eq_log       = eq_log_reg;
  assign eq_vec       = eq_vec_reg;
  assign eq_en        = eq_en_reg;
  assign eq_ci        = eq_ci_reg;
  assign eq_pi_we     = wr && (a == R_EQ_PI);
  assign eq_pi_wdata  = wr_word[15:0];
  assign eq_ovf_clr   = wr && (a == R_EQ_STATUS) && w1c_word[0];

endmodule
