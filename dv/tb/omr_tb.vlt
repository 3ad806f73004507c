// Lint waivers of the top-level testbench build (Verilator), for warnings in files outside the
// testbench (dv/tb, dv/base, dv/models, dv/agents, dv/tests and the three port checkers are
// warning-free). The simulation build stops on any warning, so each warning below would stop
// every top-level test; each is a lint finding for its file's owner, waived here only so that
// the end-to-end tests run. Remove a line once its file is clean.
`verilator_config
// omr_txb_ing_chk compares an unsigned value with zero (a comparison that is always true).
lint_off -rule UNSIGNED -file "dv/checkers/omr_txb_ing_chk.sv"
