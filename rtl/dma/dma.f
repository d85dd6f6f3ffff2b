rtl/dma/vdl_dma_addr.v
rtl/dma/vdl_dma_rd.v
rtl/dma/vdl_dma_rob.v
rtl/dma/vdl_dma_pack.v
rtl/dma/vdl_dma_wr.v
rtl/dma/vdl_dma.v
