+incdir+rtl/include
rtl/common/vdl_skid.v
rtl/common/vdl_fifo.v
rtl/common/vdl_fifo_mark.v
rtl/common/vdl_ram_1r1w.v
rtl/common/vdl_pri_enc.v
rtl/common/vdl_find_next.v
rtl/common/vdl_rr_arb.v
rtl/dma/vdl_dma_addr.v
rtl/dma/vdl_dma_rd.v
rtl/dma/vdl_dma_rob.v
rtl/dma/vdl_dma_pack.v
rtl/dma/vdl_dma_wr.v
formal/dma/dma_read_check.sv
formal/dma/dma_write_check.sv
formal/dma/dma_sva.sv
formal/dma/dma_read_tb.sv
formal/dma/dma_write_tb.sv
