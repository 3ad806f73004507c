-f rtl/common/common.f
-f dv/unit/common/common_chk.f
dv/unit/common/omr_dmq_tb.sv
