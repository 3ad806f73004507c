// Lint waivers for the design, passed to every Verilator run of `make lint`. Each waiver is
// one lint_off line with its reason in a comment on the line above it. In-line waivers in the
// RTL (lint_off comments) carry their reason beside them.
`verilator_config
