// File list of the end-to-end tests checked by the reference model (top omr_e2e_top; both
// configurations, -DCFG_BOOT selects boot-25g): the top-level bench of dv/tb (RTL, both
// wrappers, bound checkers, environment, the tests package its tests build on), then the
// reference model and scoreboard, the coverage package and its context cache probe, the
// end-to-end tests and their top.
-f dv/tb/omr_tb.f
dv/ref/omr_ref_pkg.sv
dv/cov/omr_cov_pkg.sv
dv/cov/omr_cov_ctx_probe.sv
dv/e2e/omr_e2e_pkg.sv
dv/e2e/omr_e2e_top.sv
