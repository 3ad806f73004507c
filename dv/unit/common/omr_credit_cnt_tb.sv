// Unit test of omr_credit_cnt, written from the Unit interfaces chapter, section Common cells.
// Random takes and gives (often both in one cycle, amounts from 0 up to all that is legal,
// draining to zero and filling back to INIT), resets under traffic. A caller never takes more
// than avail nor gives back more than it took. Checked in every cycle: avail equals a model of
// the credit (INIT after reset; take and give of cycle t counted in cycle t+1), and avail does
// not change between clock edges.
`ifndef TB_WIDTH
`define TB_WIDTH 8
`endif
`ifndef TB_INIT
`define TB_INIT 200
`endif
module omr_credit_cnt_tb;
  localparam int WIDTH = `TB_WIDTH;
  localparam int INIT = `TB_INIT;
  localparam int CYCLES = 40000;
  localparam int MAX_CYCLES = 100000;

  `include "unit/common/omr_unit_tb.svh"

  logic             clk = 1'b0;
  logic             rst;
  logic             take;
  logic [WIDTH-1:0] take_amt;
  logic             give;
  logic [WIDTH-1:0] give_amt;
  logic [WIDTH-1:0] avail;

  omr_credit_cnt #(
      .WIDTH(WIDTH),
      .INIT (INIT)
  ) u_dut (
      .clk     (clk),
      .rst     (rst),
      .take    (take),
      .take_amt(take_amt),
      .give    (give),
      .give_amt(give_amt),
      .avail   (avail)
  );

  always #5 clk = ~clk;

  int unsigned             cycle = 0;
  int unsigned             model = INIT;
  int unsigned             checks = 0;
  int unsigned             takes = 0;
  int unsigned             gives = 0;
  int unsigned             at_zero = 0;
  int unsigned             at_init = 0;
  int unsigned             resets = 0;
  int unsigned             pct_take = 50;
  int unsigned             pct_give = 50;
  int unsigned             phase_left = 0;
  logic        [WIDTH-1:0] avail_before;

  // Stimulus between clock edges, legal against the model's credit.
  always @(negedge clk) begin
    int unsigned t;
    int unsigned g;
    avail_before = avail;
    if (phase_left == 0) begin
      phase_left = tb_range(10, 200);
      pct_take   = tb_range(0, 100);
      pct_give   = tb_range(0, 100);
    end
    phase_left--;
    rst      = (cycle < 3) || (cycle > 50 && tb_chance(1) && tb_chance(20));
    take     = tb_chance(pct_take) && !rst;
    t        = tb_chance(20) ? model : tb_range(0, model);
    take_amt = take ? WIDTH'(t) : WIDTH'(tb_rand());
    give     = tb_chance(pct_give) && !rst;
    g        = tb_chance(20) ? INIT - model : tb_range(0, INIT - model);
    give_amt = give ? WIDTH'(g) : WIDTH'(tb_rand());
    #1;
    if (avail !== avail_before) tb_fail("avail changed between clock edges");
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > MAX_CYCLES) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
    if (cycle > 1 && avail != WIDTH'(model)) begin
      tb_fail($sformatf("cycle %0d: avail %0d, expected %0d", cycle, avail, model));
    end
    if (cycle > 1) checks++;
    if (model == 0) at_zero++;
    if (model == INIT) at_init++;
    if (rst) begin
      model = INIT;
      resets++;
    end else begin
      if (take) begin
        model -= 32'(take_amt);
        takes++;
      end
      if (give) begin
        model += 32'(give_amt);
        gives++;
      end
    end
  end

  initial begin
    tb_init_seed();
    rst  = 1'b1;
    take = 1'b0;
    give = 1'b0;
    $display("omr_credit_cnt WIDTH %0d INIT %0d", WIDTH, INIT);
    while (cycle < CYCLES) @(posedge clk);
    if (takes < 1000 || gives < 1000 || at_zero == 0 || at_init == 0) begin
      tb_fail($sformatf(
              "too little checked: %0d takes, %0d gives, %0d/%0d cycles at 0/INIT",
              takes,
              gives,
              at_zero,
              at_init
              ));
    end
    $display("%0d cycles checked: %0d takes, %0d gives, %0d at zero, %0d at INIT, %0d resets",
             checks, takes, gives, at_zero, at_init, resets);
    $display("TEST PASSED");
    $finish;
  end
endmodule
