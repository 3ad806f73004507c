// Unit test of omr_free_list, written from the Unit interfaces chapter, section Common cells.
// Random allocations (alloc_ready) and frees of allocated indices, in phases that exhaust the
// list and refill it, with resets under traffic. Checked against a model of the allocated set:
//   - an allocated index is in range and free in the model: no double allocation;
//   - alloc_valid is never high with no index free, and rises within LIVE_MAX cycles when one is
//     (within DEPTH + LIVE_MAX cycles after reset, leaving time for an initialisation);
//   - alloc_valid is held with a stable alloc_idx until alloc_ready;
//   - free_count equals the model's free count, allowing one cycle of lag while indices move,
//     exactly after two quiet cycles;
//   - every index 0 .. DEPTH-1 is allocated at least once during the test.
`ifndef TB_DEPTH
`define TB_DEPTH 16
`endif
module omr_free_list_tb;
  localparam int DEPTH = `TB_DEPTH;
  localparam int IDX_W = $clog2(DEPTH);
  localparam int CNT_W = $clog2(DEPTH + 1);
  localparam int LIVE_MAX = 4;  // test's bound: cycles from an index free to alloc_valid
  localparam int CYCLES = 40000 + 40 * DEPTH;
  localparam int MAX_CYCLES = 2 * CYCLES;

  `include "unit/common/omr_unit_tb.svh"

  logic             clk = 1'b0;
  logic             rst;
  logic             alloc_valid;
  logic             alloc_ready;
  logic [IDX_W-1:0] alloc_idx;
  logic             free_valid;
  logic [IDX_W-1:0] free_idx;
  logic [CNT_W-1:0] free_count;
  logic             init_done;  // a port beyond the interface chapter: left unchecked

  omr_free_list #(
      .DEPTH(DEPTH)
  ) u_dut (
      .clk        (clk),
      .rst        (rst),
      .alloc_valid(alloc_valid),
      .alloc_ready(alloc_ready),
      .alloc_idx  (alloc_idx),
      .free_valid (free_valid),
      .free_idx   (free_idx),
      .free_count (free_count),
      .init_done  (init_done)
  );

  always #5 clk = ~clk;

  int unsigned             cycle = 0;
  bit                      allocated        [DEPTH];
  bit                      ever             [DEPTH];
  int unsigned             n_free = DEPTH;
  int unsigned             n_free_q = DEPTH;
  int unsigned             quiet = 0;
  int unsigned             allocs = 0;
  int unsigned             frees = 0;
  int unsigned             exhausted = 0;
  int unsigned             resets = 0;
  int unsigned             since_rst = 0;
  int unsigned             wait_valid = 0;
  int unsigned             pct_alloc = 50;
  int unsigned             pct_free = 50;
  int unsigned             phase_left = 0;
  bit                      counting = 0;
  bit                      valid_q = 0;
  bit                      ready_q = 0;
  logic        [IDX_W-1:0] idx_q;

  // A random allocated index, or -1 when none is allocated.
  function automatic int pick_allocated();
    int start = tb_range(0, DEPTH - 1);
    for (int k = 0; k < DEPTH; k++) begin
      if (allocated[(start+k)%DEPTH]) return (start + k) % DEPTH;
    end
    return -1;
  endfunction

  always @(negedge clk) begin
    int i;
    if (phase_left == 0) begin
      phase_left = tb_range(DEPTH, 8 * DEPTH);
      pct_alloc  = tb_range(0, 100);
      pct_free   = tb_range(0, 100);
    end
    phase_left--;
    rst         = (cycle < 3) || (cycle > 200 && tb_chance(1) && tb_chance(5));
    alloc_ready = tb_chance(pct_alloc);
    i           = pick_allocated();
    free_valid  = !rst && i >= 0 && tb_chance(pct_free);
    free_idx    = free_valid ? IDX_W'(i) : IDX_W'(tb_rand());
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > MAX_CYCLES) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
    if (rst) begin
      for (int k = 0; k < DEPTH; k++) allocated[k] = 0;
      n_free    = DEPTH;
      n_free_q  = DEPTH;
      since_rst = 0;
      counting  = 0;
      valid_q   = 0;
      resets++;
    end else begin
      since_rst++;
      if (alloc_valid && n_free == 0) tb_fail("alloc_valid with no index free");
      if (valid_q && !ready_q && (!alloc_valid || alloc_idx !== idx_q)) begin
        tb_fail("alloc_valid dropped or alloc_idx changed before alloc_ready");
      end
      wait_valid = (n_free != 0 && !alloc_valid) ? wait_valid + 1 : 0;
      if (wait_valid > LIVE_MAX && since_rst > DEPTH + LIVE_MAX) begin
        tb_fail($sformatf("%0d indices free but alloc_valid low for %0d cycles", n_free, wait_valid
                ));
      end
      if (alloc_valid) counting = 1;
      // free_count, once the list offers indices after reset.
      if (counting) begin
        if (quiet >= 2 && 32'(free_count) != n_free) begin
          tb_fail($sformatf("quiet: free_count %0d, expected %0d", free_count, n_free));
        end
        if (32'(free_count) != n_free && 32'(free_count) != n_free_q) begin
          tb_fail($sformatf(
                  "free_count %0d, expected %0d (or %0d a cycle ago)", free_count, n_free, n_free_q
                  ));
        end
      end
      n_free_q = n_free;
      quiet    = (alloc_valid && alloc_ready) || free_valid ? 0 : quiet + 1;
      if (alloc_valid && alloc_ready) begin
        if (32'(alloc_idx) >= DEPTH) tb_fail($sformatf("allocated index %0d", alloc_idx));
        if (allocated[alloc_idx]) tb_fail($sformatf("index %0d allocated twice", alloc_idx));
        allocated[alloc_idx] = 1;
        ever[alloc_idx]      = 1;
        n_free--;
        allocs++;
        if (n_free == 0) exhausted++;
      end
      if (free_valid) begin
        allocated[free_idx] = 0;
        n_free++;
        frees++;
      end
      valid_q = alloc_valid;
    end
    ready_q = alloc_ready;
    idx_q   = alloc_idx;
  end

  initial begin
    int unsigned never;
    tb_init_seed();
    rst         = 1'b1;
    alloc_ready = 1'b0;
    free_valid  = 1'b0;
    for (int k = 0; k < DEPTH; k++) begin
      allocated[k] = 0;
      ever[k]      = 0;
    end
    $display("omr_free_list DEPTH %0d", DEPTH);
    while (cycle < CYCLES) @(posedge clk);
    never = 0;
    for (int k = 0; k < DEPTH; k++) if (!ever[k]) never++;
    if (never != 0) tb_fail($sformatf("%0d indices were never allocated", never));
    if (allocs < 1000 || exhausted == 0) begin
      tb_fail($sformatf(
              "too little checked: %0d allocations, exhausted %0d times", allocs, exhausted));
    end
    $display("%0d allocations, %0d frees, list exhausted %0d times, %0d resets", allocs, frees,
             exhausted, resets);
    $display("TEST PASSED");
    $finish;
  end
endmodule
