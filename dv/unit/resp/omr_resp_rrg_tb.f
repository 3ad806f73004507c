// File list of the read-response generator unit test (top omr_resp_rrg_tb): the common cells
// and their checkers, the generator and its checker, then the bench.
-f rtl/common/common.f
-f dv/unit/common/common_chk.f
rtl/resp/omr_resp_rrg.v
dv/checkers/omr_resp_rrg_chk.sv
dv/unit/resp/omr_resp_rrg_tb.sv
