// Unit test of the valid/ready storage cells omr_sync_fifo, omr_ram_fifo (-DTB_RAM_FIFO; with
// -DTB_SYNC_TIMING its SYNC_TIMING = 1) and omr_skid_buf (-DTB_SKID, two entries, no count
// port), written from the Unit interfaces chapter, section Common cells, and the Common cells
// chapter, FIFOs.
// Random valid/ready traffic in phases (random, fill, drain, full rate) with resets under
// traffic, checked against a queue model:
//   - every popped word is the model's head, in order, with no word invented or lost;
//   - count is the number of words held; s_ready is high exactly when fewer than DEPTH are held;
//   - omr_sync_fifo and omr_skid_buf: m_valid is high exactly when a word is held (a word
//     written in cycle t is visible in cycle t+1), and so omr_ram_fifo with SYNC_TIMING = 1;
//     omr_ram_fifo: m_valid only when a word is held, and within RAM_LAT_MAX cycles of one
//     being held;
//   - m_valid and m_data, s_ready and count are registered: inputs change between clock edges
//     and no output may follow them before the next edge;
//   - m_valid is held with stable m_data until m_ready;
//   - at full rate (DEPTH >= 2), one push and one pop in every cycle after the fill;
//   - after reset, nothing is held.
`ifdef TB_SKID
`define TB_DEPTH 2
`endif
`ifndef TB_DEPTH
`define TB_DEPTH 4
`endif
module omr_fifo_tb;
  localparam int WIDTH = 16;
  localparam int DEPTH = `TB_DEPTH;
  localparam int CNT_W = $clog2(DEPTH + 1);
`ifdef TB_RAM_FIFO
`ifdef TB_SYNC_TIMING
  localparam int SYNC_TIMING = 1;
  localparam bit IS_RAM = 1'b0;
`else
  localparam int SYNC_TIMING = 0;
  localparam bit IS_RAM = 1'b1;
`endif
  localparam string DUT_NAME = "omr_ram_fifo";
`elsif TB_SKID
  localparam bit IS_RAM = 1'b0;
  localparam string DUT_NAME = "omr_skid_buf";
`else
  localparam bit IS_RAM = 1'b0;
  localparam string DUT_NAME = "omr_sync_fifo";
`endif
  localparam int RAM_LAT_MAX = 4;  // test's bound: cycles from held to m_valid, RAM FIFO
  localparam int CYCLES = 40000;
  localparam int MAX_CYCLES = 200000;

  `include "unit/common/omr_unit_tb.svh"

  logic             clk = 1'b0;
  logic             rst;
  logic             s_valid;
  logic             s_ready;
  logic [WIDTH-1:0] s_data;
  logic             m_valid;
  logic             m_ready;
  logic [WIDTH-1:0] m_data;
  logic [CNT_W-1:0] count;

`ifdef TB_SKID
  omr_skid_buf #(
      .WIDTH(WIDTH)
  ) u_dut (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data)
  );
  // The skid buffer has no count port.
  assign count = '0;
  localparam bit HAS_COUNT = 1'b0;
`elsif TB_RAM_FIFO
  omr_ram_fifo #(
      .WIDTH      (WIDTH),
      .DEPTH      (DEPTH),
      .SYNC_TIMING(SYNC_TIMING)
  ) u_dut (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .count  (count)
  );
  localparam bit HAS_COUNT = 1'b1;
`else
  omr_sync_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .count  (count)
  );
  localparam bit HAS_COUNT = 1'b1;
`endif

  always #5 clk = ~clk;

  // Phases: 0 random, 1 fill, 2 drain, 3 full rate.
  int unsigned                   cycle = 0;
  int unsigned                   phase = 0;
  int unsigned                   phase_left = 0;
  int unsigned                   pct_in = 50;
  int unsigned                   pct_out = 50;
  int unsigned                   pops = 0;
  int unsigned                   pushes = 0;
  int unsigned                   resets = 0;
  int unsigned                   full_rate_cycles = 0;
  int unsigned                   full_rate_checked = 0;
  int unsigned                   held_wait = 0;
  bit                            done = 0;
  bit                            s_taken = 0;
  logic        [      WIDTH-1:0] model                 [$];
  logic        [WIDTH+CNT_W+1:0] outs;

  // Stimulus, between clock edges. The source holds a beat until it is taken.
  always @(negedge clk) begin
    outs = {s_ready, m_valid, m_data, count};
    if (phase_left == 0) begin
      phase      = done ? 2 : tb_range(0, 3);
      phase_left = tb_range(20, 400);
      case (phase)
        0: begin
          pct_in  = tb_range(10, 90);
          pct_out = tb_range(10, 90);
        end
        1: begin
          pct_in  = 90;
          pct_out = 10;
        end
        2: begin
          pct_in  = 10;
          pct_out = 90;
        end
        default: begin
          pct_in  = 100;
          pct_out = 100;
        end
      endcase
    end
    phase_left--;
    rst = (cycle < 4) || (!done && cycle > 100 && tb_chance(1) && tb_chance(20));
    if (done) pct_in = 0;
    if (rst || !s_valid || s_taken) begin
      s_valid = tb_chance(pct_in);
      s_data  = WIDTH'(tb_rand());
    end
    m_ready = tb_chance(pct_out);
    #1;
    if ({s_ready, m_valid, m_data, count} !== outs) begin
      tb_fail($sformatf(
              "an output changed between clock edges (was %h, now %h)",
              outs,
              {
                s_ready, m_valid, m_data, count
              }
              ));
    end
  end

  // Checks at the clock edge, on the values the DUT samples.
  logic             m_valid_q = 1'b0;
  logic             m_ready_q = 1'b0;
  logic [WIDTH-1:0] m_data_q;
  bit               rst_q = 1'b1;

  always @(posedge clk) begin
    cycle++;
    if (cycle > MAX_CYCLES) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
    s_taken = s_valid && s_ready && !rst;
    if (rst) begin
      model = {};
      resets++;
      full_rate_cycles = 0;
    end else begin
      if (rst_q && (m_valid || (HAS_COUNT && count != 0))) begin
        tb_fail($sformatf("after reset: m_valid %b count %0d", m_valid, count));
      end
      if (m_valid_q && !m_ready_q && !rst_q && (!m_valid || m_data !== m_data_q)) begin
        tb_fail("m_valid dropped or m_data changed before m_ready");
      end
      if (HAS_COUNT && count != CNT_W'(model.size())) begin
        tb_fail($sformatf("count %0d, model holds %0d", count, model.size()));
      end
      if (s_ready != (model.size() < DEPTH)) begin
        tb_fail($sformatf("s_ready %b with %0d of %0d held", s_ready, model.size(), DEPTH));
      end
      if (m_valid && model.size() == 0) tb_fail("m_valid with nothing held");
      if (!IS_RAM && m_valid != (model.size() != 0)) begin
        tb_fail($sformatf("m_valid %b with %0d held", m_valid, model.size()));
      end
      held_wait = (model.size() != 0 && !m_valid) ? held_wait + 1 : 0;
      if (held_wait > RAM_LAT_MAX) tb_fail("a word is held but m_valid stays low");
      // Full rate: after the fill, both sides must move in every cycle.
      full_rate_cycles = (phase == 3 && pct_in == 100) ? full_rate_cycles + 1 : 0;
      if (DEPTH >= 2 && full_rate_cycles > DEPTH + 8) begin
        if (!(s_valid && s_ready && m_valid)) begin
          tb_fail("full rate not sustained: a cycle without both a push and a pop");
        end
        full_rate_checked++;
      end
      if (m_valid && m_ready) begin
        if (m_data !== model[0]) begin
          tb_fail($sformatf("pop %0d: data %h, expected %h", pops, m_data, model[0]));
        end
        void'(model.pop_front());
        pops++;
      end
      if (s_valid && s_ready) begin
        model.push_back(s_data);
        pushes++;
      end
    end
    m_valid_q <= m_valid;
    m_ready_q <= m_ready;
    m_data_q  <= m_data;
    rst_q     <= rst;
  end

  initial begin
    tb_init_seed();
    rst     = 1'b1;
    s_valid = 1'b0;
    m_ready = 1'b0;
    $display("%s DEPTH %0d%s", DUT_NAME, DEPTH, IS_RAM ? "" : ", the timing of omr_sync_fifo");
    while (cycle < CYCLES) @(posedge clk);
    done = 1;
    while (model.size() != 0 || cycle < CYCLES + 100) @(posedge clk);
    if (pops < 1000) tb_fail($sformatf("only %0d pops checked", pops));
    $display("%0d pushes, %0d pops checked, %0d resets, %0d full-rate cycles checked", pushes,
             pops, resets, full_rate_checked);
    $display("TEST PASSED");
    $finish;
  end
endmodule
