-f rtl/common/common.f
-f dv/unit/common/common_chk.f
dv/unit/common/omr_async_fifo_tb.sv
