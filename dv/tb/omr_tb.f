// File list of the top-level testbench omr_tb_top (both configurations; -DCFG_BOOT selects
// boot-25g). The RTL, both configuration wrappers, every bound checker, then the environment.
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
dv/tests/omr_tests_pkg.sv
dv/tb/omr_tb_dut.sv
dv/tb/omr_tb_top.sv
