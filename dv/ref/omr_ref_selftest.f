// File list of the reference model's self-test (top omr_ref_selftest_top): the environment's
// packages without the design, the reference model, the self-test.
dv/tb/omr_tb_cfg_pkg.sv
dv/base/omr_clk_if.sv
dv/tb/omr_rst_if.sv
dv/tb/omr_axi4_if.sv
dv/tb/omr_axil_if.sv
dv/tb/omr_axis_if.sv
dv/base/omr_base_pkg.sv
dv/tb/omr_dv_pkg.sv
dv/ref/omr_ref_pkg.sv
dv/ref/omr_ref_selftest_pkg.sv
dv/ref/omr_ref_selftest_top.sv
