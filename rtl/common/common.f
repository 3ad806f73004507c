rtl/common/omr_ram_1rw.v
rtl/common/omr_ram_1r1w.v
rtl/common/omr_ram_asap7.v
rtl/common/omr_rf_asap7.v
rtl/common/omr_ram_2clk.v
rtl/common/omr_sync_fifo.v
rtl/common/omr_ram_fifo.v
rtl/common/omr_skid_buf.v
rtl/common/omr_rr_arb.v
rtl/common/omr_wrr_arb.v
rtl/common/omr_credit_cnt.v
rtl/common/omr_free_list.v
rtl/common/omr_key_fifo.v
rtl/common/omr_sync.v
rtl/common/omr_reset_sync.v
rtl/common/omr_async_fifo.v
rtl/common/omr_dmq.v
rtl/common/omr_crc32.v
rtl/common/omr_csum16.v
rtl/common/omr_clk_gate.v
rtl/common/omr_toeplitz.v
