+incdir+rtl/common
rtl/common/vdl_ram_1r1w.v
rtl/common/vdl_ram_1p.v
rtl/common/vdl_fifo.v
rtl/common/vdl_fifo_mark.v
rtl/common/vdl_fifo_ram.v
rtl/common/vdl_skid.v
rtl/common/vdl_sync.v
rtl/common/vdl_rst_sync.v
rtl/common/vdl_crc32_64.v
rtl/common/vdl_pri_enc.v
rtl/common/vdl_find_next.v
rtl/common/vdl_rr_arb.v
