// File list of the top-level testbench omr_tb_top (both configurations; -DCFG_BOOT selects
// boot-25g): one compile per configuration serves every top-level test. The RTL, both
// configuration wrappers, every bound checker, the environment, the reference model and
// scoreboard, the coverage package and its context cache probe, the tests, then the top.
dv/tb/omr_tb.vlt
-f rtl/omr.f
rtl/top/omr_enclosure_100g.v
rtl/top/omr_boot_25g.v
-f dv/tb/omr_tb_chk.f
dv/tb/omr_tb_cfg_pkg.sv
dv/base/omr_clk_if.sv
dv/tb/omr_rst_if.sv
dv/tb/omr_axi4_if.sv
dv/tb/omr_axil_if.sv
dv/tb/omr_axis_if.sv
dv/base/omr_base_pkg.sv
dv/tb/omr_dv_pkg.sv
dv/ref/omr_ref_pkg.sv
dv/cov/omr_cov_pkg.sv
dv/cov/omr_cov_ctx_probe.sv
dv/e2e/omr_e2e_pkg.sv
dv/tb/omr_tb_dut.sv
dv/tb/omr_tb_lat_probe.sv
dv/tb/omr_tb_rate_probe.sv
dv/tb/omr_tb_retx_probe.sv
dv/tb/omr_tb_retx_trace.sv
dv/tb/omr_tb_ack_path_probe.sv
dv/tb/omr_tb_wake_probe.sv
dv/tb/omr_tb_top.sv
