-Idv/unit/dma
-f rtl/common/common.f
-f rtl/dma/dma.f
-f dv/unit/common/common_chk.f
dv/checkers/omr_dma_chk.sv
dv/checkers/omr_dma_hdl_chk.sv
dv/checkers/omr_dma_split_chk.sv
dv/checkers/omr_dma_rd_issue_chk.sv
dv/checkers/omr_dma_rd_rob_chk.sv
dv/checkers/omr_dma_rd_drain_chk.sv
dv/checkers/omr_dma_rd_out_chk.sv
dv/checkers/omr_dma_scat_chk.sv
dv/checkers/omr_dma_wr_ctl_chk.sv
dv/checkers/omr_dma_wr_data_chk.sv
dv/unit/dma/omr_dma_tb_cfg_pkg.sv
dv/unit/dma/omr_dma_rd_if.sv
dv/unit/dma/omr_dma_wr_if.sv
dv/unit/dma/omr_dma_gat_if.sv
dv/unit/dma/omr_dma_sc_if.sv
dv/unit/dma/omr_dma_rxb_if.sv
dv/unit/dma/omr_dma_axi_if.sv
dv/unit/dma/omr_dma_misc_if.sv
dv/unit/dma/omr_dma_tb_hold_chk.sv
dv/unit/dma/omr_dma_tb_axi_chk.sv
dv/unit/dma/omr_dma_tb_pkg.sv
dv/unit/dma/omr_dma_tb.sv
