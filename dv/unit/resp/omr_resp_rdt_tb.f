// File list of the read-request table unit test (top omr_resp_rdt_tb): the common cells and
// their checkers, the table and its checker, then the bench.
-f rtl/common/common.f
-f dv/unit/common/common_chk.f
dv/checkers/omr_dmq_chk.sv
rtl/resp/omr_resp_rdt.v
dv/checkers/omr_resp_rdt_chk.sv
dv/unit/resp/omr_resp_rdt_tb.sv
