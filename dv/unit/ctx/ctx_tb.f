-Idv/unit/ctx
-f rtl/common/common.f
-f rtl/ctx/ctx.f
dv/unit/ctx/omr_ctx_tb_cfg_pkg.sv
dv/unit/ctx/omr_ctx_client_if.sv
dv/unit/ctx/omr_ctx_dma_if.sv
dv/unit/ctx/omr_ctx_misc_if.sv
dv/unit/ctx/omr_ctx_client_chk.sv
dv/unit/ctx/omr_ctx_port_chk.sv
dv/unit/ctx/omr_ctx_tb_pkg.sv
dv/unit/ctx/omr_ctx_tb.sv
