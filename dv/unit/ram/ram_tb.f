// Two-port RAM wrapper test: the wrapper, its ASAP7 tiling, the behavioural models of the
// register-file macros (used only with -DOMR_ASAP7), the wrapper's bound checker, the bench.
rtl/common/omr_ram_1r1w.v
rtl/common/omr_rf_asap7.v
dv/models/asap7/omr_rf_macro_model.v
dv/models/asap7/fakeregfile_32x46.v
dv/models/asap7/fakeregfile_64x64.v
dv/models/asap7/fakeregfile_128x64.v
dv/checkers/omr_stream_chk.sv
dv/checkers/omr_ram_1r1w_chk.sv
dv/unit/ram/omr_ram_1r1w_tb.sv
