// Unit test of the arbiters omr_rr_arb and omr_wrr_arb (-DTB_WRR), written from the Unit
// interfaces chapter, section Common cells. N requesters (-DTB_N=n), random requests that are
// mostly held until served, random accepts, phases where all request and every grant is
// accepted, resets under traffic. Checked in every cycle:
//   - grant is one-hot or zero, only to a requester, and not zero while any requester asks;
//   - grant_idx is the index of the grant;
//   - the grant follows the round-robin rule: after an accepted grant to g, the next grant is
//     the first requester after g in cyclic order; for omr_wrr_arb, g keeps the grant while it
//     requests until it has had max(weight[g], 1) accepted grants in a row;
//   - fairness bound: a requester that keeps requesting is granted before the others have had
//     more than N-1 accepted grants (the sum of the others' max(weight, 1) for omr_wrr_arb).
`ifndef TB_N
`define TB_N 5
`endif
module omr_arb_tb;
  localparam int N = `TB_N;
  localparam int IDX_W = (N > 1) ? $clog2(N) : 1;
  localparam int WEIGHT_W = 4;
  localparam int CYCLES = 40000;
  localparam int MAX_CYCLES = 100000;

  `include "unit/common/omr_unit_tb.svh"

  logic                  clk = 1'b0;
  logic                  rst;
  logic [         N-1:0] req;
  logic [         N-1:0] grant;
  logic [     IDX_W-1:0] grant_idx;
  logic                  accept;
  logic                  accept_en;
  logic [N*WEIGHT_W-1:0] weight;

`ifdef TB_WRR
  localparam string DUT_NAME = "omr_wrr_arb";
  omr_wrr_arb #(
      .N       (N),
      .WEIGHT_W(WEIGHT_W)
  ) u_dut (
      .clk      (clk),
      .rst      (rst),
      .req      (req),
      .weight   (weight),
      .grant    (grant),
      .grant_idx(grant_idx),
      .accept   (accept)
  );
`else
  localparam string DUT_NAME = "omr_rr_arb";
  omr_rr_arb #(
      .N(N)
  ) u_dut (
      .clk      (clk),
      .rst      (rst),
      .req      (req),
      .grant    (grant),
      .grant_idx(grant_idx),
      .accept   (accept)
  );
`endif

  // accept may depend on grant; it is only raised with a grant.
  assign accept = accept_en && (grant != '0);

  always #5 clk = ~clk;

  // Effective weight of requester i: 1 for the round-robin arbiter, max(weight, 1) otherwise.
  function automatic int unsigned eff_weight(int i);
`ifdef TB_WRR
    int unsigned w = 32'(weight[i*WEIGHT_W+:WEIGHT_W]);
    return (w == 0) ? 1 : w;
`else
    return 1;
`endif
  endfunction

  int unsigned cycle = 0;
  int unsigned phase_left = 0;
  bit          all_req_phase = 0;
  int unsigned pct_new = 30;
  int unsigned pct_drop = 5;
  int unsigned pct_acc = 70;
  bit          taken             [N];
  int unsigned accepts = 0;
  int unsigned rule_checks = 0;
  int unsigned resets = 0;
  int unsigned full_runs = 0;
  bit          has_last = 0;
  int unsigned last = 0;
  int unsigned run = 0;
  int unsigned waited            [N];
  int unsigned bound             [N];

  // Stimulus between clock edges: a requester holds its request until its grant is accepted,
  // or drops it now and then.
  always @(negedge clk) begin
    if (phase_left == 0) begin
      phase_left    = tb_range(20, 300);
      all_req_phase = tb_chance(25);
      pct_new       = tb_range(5, 80);
      pct_drop      = tb_range(0, 10);
      pct_acc       = tb_range(20, 100);
    end
    phase_left--;
    rst = (cycle < 3) || (cycle > 50 && tb_chance(1) && tb_chance(20));
    for (int i = 0; i < N; i++) begin
      if (all_req_phase) req[i] = 1'b1;
      else if (!req[i] || taken[i]) req[i] = tb_chance(pct_new);
      else if (tb_chance(pct_drop)) req[i] = 1'b0;
    end
    accept_en = all_req_phase || tb_chance(pct_acc);
  end

  function automatic int expected_grant();
    if (!has_last) return -1;
    if (req[last] && run < eff_weight(last)) return last;
    for (int k = 1; k <= N; k++) begin
      if (req[(last+k)%N]) return (last + k) % N;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    int exp_g;
    cycle++;
    if (cycle > MAX_CYCLES) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
    for (int i = 0; i < N; i++) taken[i] = 0;
    if (rst) begin
      has_last = 0;
      resets++;
      for (int i = 0; i < N; i++) waited[i] = 0;
    end else begin
      if ((grant & (grant - 1'b1)) != '0) tb_fail($sformatf("grant %b is not one-hot", grant));
      if ((grant & ~req) != '0)
        tb_fail($sformatf("grant %b to a non-requester, req %b", grant, req));
      if (req != '0 && grant == '0) tb_fail($sformatf("no grant with req %b", req));
      if (grant != '0 && grant != (N'(1) << grant_idx)) begin
        tb_fail($sformatf("grant_idx %0d does not match grant %b", grant_idx, grant));
      end
      exp_g = expected_grant();
      if (exp_g >= 0) begin
        rule_checks++;
        if (grant != (N'(1) << exp_g)) begin
          tb_fail($sformatf(
                  "req %b, %0d accepted grant(s) in a row to %0d: grant %b, not %0d",
                  req,
                  run,
                  last,
                  grant,
                  exp_g
                  ));
        end
      end
      if (accept) begin
        accepts++;
        taken[grant_idx] = 1;
        if (has_last && grant_idx == IDX_W'(last) && run < eff_weight(last)) run++;
        else run = 1;
        last     = 32'(grant_idx);
        has_last = 1;
        if (run == eff_weight(last) && all_req_phase) full_runs++;
        for (int i = 0; i < N; i++) begin
          if (!req[i] || i == int'(grant_idx)) waited[i] = 0;
          else if (++waited[i] > bound[i]) begin
            tb_fail($sformatf("requester %0d waited for more than %0d accepted grants", i, bound[i]
                    ));
          end
        end
      end else begin
        for (int i = 0; i < N; i++) if (!req[i]) waited[i] = 0;
      end
    end
  end

  initial begin
    tb_init_seed();
    rst       = 1'b1;
    req       = '0;
    accept_en = 1'b0;
    for (int i = 0; i < N; i++) begin
      weight[i*WEIGHT_W+:WEIGHT_W] = WEIGHT_W'(tb_chance(50) ? tb_range(0, 3) : tb_range(0, 15));
      taken[i]                     = 0;
      waited[i]                    = 0;
    end
    for (int i = 0; i < N; i++) begin
      bound[i] = 0;
      for (int j = 0; j < N; j++) if (j != i) bound[i] += eff_weight(j);
    end
    $display("%s N %0d weights %h", DUT_NAME, N, weight);
    while (cycle < CYCLES) @(posedge clk);
    if (accepts < 1000 || rule_checks < 1000 || full_runs == 0) begin
      tb_fail($sformatf(
              "too little checked: %0d accepts, %0d rule checks, %0d full runs",
              accepts,
              rule_checks,
              full_runs
              ));
    end
    $display("%0d accepted grants, %0d grants checked against the rule, %0d full weight runs",
             accepts, rule_checks, full_runs);
    $display("%0d resets", resets);
    $display("TEST PASSED");
    $finish;
  end
endmodule
