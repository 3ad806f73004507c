// Lint waivers of the TX frame builder unit test build (Verilator), for warnings in files outside
// dv/unit/txb. The simulation build stops on any warning, so each would stop the test; each is
// a lint finding for its file's owner, waived here only so that the test runs.
`verilator_config
// omr_txb_ing_chk compares an unsigned value with zero (a comparison that is always true).
lint_off -rule UNSIGNED -file "dv/checkers/omr_txb_ing_chk.sv"
