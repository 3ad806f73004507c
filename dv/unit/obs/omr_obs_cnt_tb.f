-f rtl/common/common.f
-f dv/unit/common/common_chk.f
rtl/obs/omr_obs_cnt.v
dv/checkers/omr_obs_cnt_chk.sv
dv/unit/obs/omr_obs_cnt_tb.sv
