rtl/dma/omr_dma_split.v
rtl/dma/omr_dma_rot.v
rtl/dma/omr_dma_merge.v
rtl/dma/omr_dma_rd_issue.v
rtl/dma/omr_dma_rd_rob.v
rtl/dma/omr_dma_rd_drain.v
rtl/dma/omr_dma_rd_out.v
rtl/dma/omr_dma_scat.v
rtl/dma/omr_dma_wr_ctl.v
rtl/dma/omr_dma_wr_data.v
rtl/dma/omr_dma.v
