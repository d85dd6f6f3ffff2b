rtl/sva/vdl_dma_sva.sv
rtl/sva/vdl_dma_rd_sva.sv
rtl/sva/vdl_dma_rob_sva.sv
rtl/sva/vdl_dma_wr_sva.sv
