rtl/top/omr_top.v
