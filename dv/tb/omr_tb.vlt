// Lint waivers of the top-level testbench build (Verilator), for warnings in files outside the
// testbench (dv/tb, dv/base, dv/models, dv/agents, dv/tests and the three port checkers are
// warning-free). The simulation build stops on any warning, so each warning below would stop
// every top-level test; each is a lint finding for its file's owner (make lint reports the RTL
// ones), waived here only so that the end-to-end tests run. Remove a line once its file is
// clean.
`verilator_config
// rtl/ctx/omr_ctx.v leaves an instance's init_done output unconnected.
lint_off -rule PINMISSING -file "rtl/ctx/omr_ctx.v"
// Bound checkers of other units compare or assign mixed widths; their checks are unaffected.
lint_off -rule WIDTHEXPAND -file "dv/checkers/omr_credit_cnt_chk.sv"
lint_off -rule WIDTHEXPAND -file "dv/checkers/omr_dmq_chk.sv"
lint_off -rule WIDTHEXPAND -file "dv/checkers/omr_seg_chk.sv"
lint_off -rule WIDTHEXPAND -file "dv/checkers/omr_dma_chk.sv"
// omr_txb_ing_chk compares an unsigned value with zero (a comparison that is always true).
lint_off -rule UNSIGNED -file "dv/checkers/omr_txb_ing_chk.sv"
