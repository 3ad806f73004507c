dv/checkers/omr_stream_chk.sv
dv/checkers/omr_ram_1rw_chk.sv
dv/checkers/omr_ram_1r1w_chk.sv
dv/checkers/omr_ram_2clk_chk.sv
dv/checkers/omr_sync_fifo_chk.sv
dv/checkers/omr_ram_fifo_chk.sv
dv/checkers/omr_skid_buf_chk.sv
dv/checkers/omr_rr_arb_chk.sv
dv/checkers/omr_wrr_arb_chk.sv
dv/checkers/omr_credit_cnt_chk.sv
dv/checkers/omr_free_list_chk.sv
dv/checkers/omr_key_fifo_chk.sv
dv/checkers/omr_sync_chk.sv
dv/checkers/omr_reset_sync_chk.sv
dv/checkers/omr_async_fifo_chk.sv
dv/checkers/omr_dmq_chk.sv
dv/checkers/omr_crc32_chk.sv
dv/checkers/omr_csum16_chk.sv
dv/checkers/omr_clk_gate_chk.sv
dv/checkers/omr_toeplitz_chk.sv
