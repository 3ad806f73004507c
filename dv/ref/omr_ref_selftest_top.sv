// omr_ref_selftest_top: top of the reference model's self-test. No design: an environment is
// built (its instances' memory models and firmware agents, never started) for the model to
// read, the directed cases of omr_ref_selftest run, and the verdict is printed. A clock and
// the cycle watchdog bound the run.
module omr_ref_selftest_top;
  import omr_base_pkg::*;
  import omr_dv_pkg::*;
  import omr_ref_selftest_pkg::*;

  logic clk = 1'b0;
  always #1.25 clk = ~clk;
  omr_clk_if core_if (.clk(clk));

  initial begin
    omr_env          env;
    omr_ref_selftest t;
    env = new("env");
    env.set_clk_vifs(core_if, core_if);
    env.build("ref_selftest");
    fork
      env.wd.run();
    join_none
    t = new("ref_selftest", env);
    @(posedge clk);
    t.run_cases();
    omr_report::finish();
  end
endmodule
