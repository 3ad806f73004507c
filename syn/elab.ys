# Elaboration check, run after read_slang has read one configuration (see the Makefile's elab
# target). It fails, through an assertion, on:
#   - a latch anywhere but in omr_clk_gate (the design's only intended latch): read_slang
#     flattens the hierarchy, so a latch is attributed to its source file, and one module is
#     one file, rtl/common/omr_clk_gate.v;
#   - a combinational loop, a multiply driven net or a used net without a driver (check).
# Latch cell types: $dlatch, $adlatch, $dlatchsr, $sr and their gate-level $_DLATCH*_ and
# $_SR_*_ forms.
hierarchy -check
proc
dump t:$*latch* t:$_DLATCH* t:$sr t:$_SR_* %u %u %u a:src=*omr_clk_gate.v:* %d
select -assert-none t:$*latch* t:$_DLATCH* t:$sr t:$_SR_* %u %u %u a:src=*omr_clk_gate.v:* %d
flatten
check -assert
