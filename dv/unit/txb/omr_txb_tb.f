// File list of the TX frame builder unit test (top omr_txb_tb); -DTB_DATA_W=128 selects the
// boot-25g sizes. The RTL, the bound checkers of the unit and of the common cells it uses,
// the base classes, then the bench.
dv/unit/txb/omr_txb_tb.vlt
-f rtl/common/common.f
-f rtl/txb/txb.f
dv/checkers/omr_stream_chk.sv
dv/checkers/omr_ram_1rw_chk.sv
dv/checkers/omr_ram_1r1w_chk.sv
dv/checkers/omr_sync_fifo_chk.sv
dv/checkers/omr_ram_fifo_chk.sv
dv/checkers/omr_skid_buf_chk.sv
dv/checkers/omr_sync_chk.sv
dv/checkers/omr_reset_sync_chk.sv
dv/checkers/omr_async_fifo_chk.sv
dv/checkers/omr_crc32_chk.sv
dv/checkers/omr_csum16_chk.sv
dv/checkers/omr_txb_chk.sv
dv/checkers/omr_txb_ing_chk.sv
dv/checkers/omr_txb_pair_chk.sv
dv/checkers/omr_txb_egr_chk.sv
dv/checkers/omr_txb_beat_chk.sv
dv/base/omr_clk_if.sv
dv/base/omr_base_pkg.sv
dv/unit/txb/omr_txb_tb_if.sv
dv/unit/txb/omr_txb_tb_pair_if.sv
dv/unit/txb/omr_txb_tb_pkg.sv
dv/unit/txb/omr_txb_tb.sv
