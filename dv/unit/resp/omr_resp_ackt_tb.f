// File list of the ACK coalescing timer unit test (top omr_resp_ackt_tb): the common cells and
// their checkers, the unit and its checker, then the bench.
-f rtl/common/common.f
-f dv/unit/common/common_chk.f
rtl/resp/omr_resp_ackt.v
dv/checkers/omr_resp_ackt_chk.sv
dv/unit/resp/omr_resp_ackt_tb.sv
