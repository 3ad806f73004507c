// Unit test of the two-port RAM wrapper omr_ram_1r1w, written from its header (one write and
// one read per cycle at independent addresses; read data one cycle after rd_en, held until
// the next read; a read of the address written in the same cycle returns the old word; lanes
// written under wr_mask). Geometry from -DTB_WIDTH, -DTB_DEPTH, -DTB_LANES; with -DOMR_ASAP7
// the wrapper tiles the register-file macros (omr_rf_asap7) over their behavioural models
// (dv/models/asap7), whose output is unknown after a cycle without a read, so the wrapper's
// hold register is exercised. Random writes and reads, in phases of write and read density
// and of address ranges (the whole array, one word, the last row of macros), against a model
// array with a known-bit mask: every read word and every held word is compared, bit by bit
// where written. The test fails if fewer than 1000 compared reads were made, or if a read
// of a written word in the cycle of its write or of an address in each macro row is missing.
// -DTB_HOLD=0 builds the wrapper without its hold guarantee (HOLD = 0): read data is compared
// only in the cycle after its read, and the held-word compares are not made.
`ifndef TB_HOLD
`define TB_HOLD 1
`endif
`ifndef TB_WIDTH
`define TB_WIDTH 64
`endif
`ifndef TB_DEPTH
`define TB_DEPTH 128
`endif
`ifndef TB_LANES
`define TB_LANES 1
`endif
module omr_ram_1r1w_tb;
  localparam int WIDTH = `TB_WIDTH;
  localparam int DEPTH = `TB_DEPTH;
  localparam int LANES = `TB_LANES;
  localparam int HOLD = `TB_HOLD;
  localparam int LANE_W = WIDTH / LANES;
  localparam int AW = $clog2(DEPTH);
  localparam int CYCLES = 20000 + 40 * DEPTH;
  localparam int ROWS_CHECKED = (DEPTH + 127) / 128;

  `include "unit/common/omr_unit_tb.svh"

  logic             clk = 1'b0;
  logic             wr_en;
  logic [LANES-1:0] wr_mask;
  logic [   AW-1:0] wr_addr;
  logic [WIDTH-1:0] wr_data;
  logic             rd_en;
  logic [   AW-1:0] rd_addr;
  logic [WIDTH-1:0] rd_data;

  omr_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .LANES(LANES),
      .HOLD (HOLD)
  ) u_dut (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_mask(wr_mask),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  always #5 clk = ~clk;

  logic        [WIDTH-1:0] model          [       DEPTH];
  logic        [WIDTH-1:0] known          [       DEPTH];
  logic        [WIDTH-1:0] exp_data;
  logic        [WIDTH-1:0] exp_known;
  bit                      exp_valid = 0;
  int unsigned             cycle = 0;
  int unsigned             reads = 0;
  int unsigned             collisions = 0;
  int unsigned             held = 0;
  bit                      rd_last = 1'b0;
  bit                      row_read       [ROWS_CHECKED];
  int unsigned             phase_left = 0;
  int unsigned             pct_wr = 50;
  int unsigned             pct_rd = 50;
  int unsigned             mode = 0;

  function automatic logic [AW-1:0] pick_addr();
    case (mode)
      1: return AW'(DEPTH - 1);
      2: return AW'(tb_range((DEPTH > 128) ? ((DEPTH - 1) / 128) * 128 : 0, DEPTH - 1));
      default: return AW'(tb_range(0, DEPTH - 1));
    endcase
  endfunction

  function automatic logic [WIDTH-1:0] rand_word();
    logic [WIDTH+31:0] w;
    for (int b = 0; b < WIDTH; b += 32) w[b+:32] = tb_rand();
    return w[WIDTH-1:0];
  endfunction

  initial begin
    tb_init_seed();
    for (int a = 0; a < DEPTH; a++) known[a] = '0;
  end

  // Stimulus on the falling edge.
  always @(negedge clk) begin
    if (phase_left == 0) begin
      phase_left = tb_range(20, 400);
      pct_wr     = tb_range(0, 100);
      pct_rd     = tb_range(10, 100);
      mode       = tb_range(0, 3) == 0 ? tb_range(1, 2) : 0;
    end
    phase_left--;
    wr_en   = tb_chance(pct_wr);
    wr_mask = LANES'(tb_rand());
    if (tb_chance(30)) wr_mask = '1;
    wr_addr = pick_addr();
    wr_data = rand_word();
    rd_en   = tb_chance(pct_rd);
    rd_addr = (wr_en && tb_chance(10)) ? wr_addr : pick_addr();
  end

  // Check and model update on the rising edge: the read samples the model before this
  // cycle's write.
  always @(posedge clk) begin
    cycle++;
    if (cycle > 2) begin
      if (exp_valid && (HOLD != 0 || rd_last)) begin
        if (((rd_data ^ exp_data) & exp_known) !== '0) begin
          tb_fail($sformatf(
                  "cycle %0d: read data %h, expected %h under known bits %h",
                  cycle,
                  rd_data,
                  exp_data,
                  exp_known
                  ));
        end
        if (!rd_en) held++;
      end
      if (rd_en) begin
        exp_valid = 1;
        exp_data  = model[rd_addr];
        exp_known = known[rd_addr];
        if (exp_known != '0) begin
          reads++;
          row_read[32'(rd_addr)/128] = 1;
        end
        if (wr_en && wr_addr == rd_addr && wr_mask != '0 && exp_known != '0) collisions++;
      end
      rd_last = rd_en;
      if (wr_en) begin
        for (int l = 0; l < LANES; l++) begin
          if (wr_mask[l]) begin
            model[wr_addr][l*LANE_W+:LANE_W] = wr_data[l*LANE_W+:LANE_W];
            known[wr_addr][l*LANE_W+:LANE_W] = '1;
          end
        end
      end
    end
    if (cycle == CYCLES) begin
      if (reads < 1000) tb_fail($sformatf("only %0d compared reads", reads));
      if (collisions == 0) tb_fail("no read of a word in the cycle of its write");
      if (held == 0 && HOLD != 0) tb_fail("no held read data compared");
      foreach (row_read[r]) if (!row_read[r]) tb_fail($sformatf("no read in macro row %0d", r));
`ifdef OMR_ASAP7
      $display("RESULT width=%0d depth=%0d lanes=%0d macro_shape=%0d rows=%0d cols=%0d", WIDTH,
               DEPTH, LANES, u_dut.g_macro.u_asap7.MACRO, u_dut.g_macro.u_asap7.ROWS,
               u_dut.g_macro.u_asap7.COLS);
`endif
      $display("RESULT reads=%0d same_cycle_collisions=%0d held_compares=%0d", reads, collisions,
               held);
      $display("TEST PASSED");
      $finish;
    end
  end

endmodule
