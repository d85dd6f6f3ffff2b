[tasks]
read
write

[options]
mode bmc
read: depth 12
write: depth 16

[engines]
smtbmc bitwuzla

[script]
read: read_slang -DFORMAL -I. vdl_skid.v vdl_fifo.v vdl_fifo_mark.v vdl_ram_1r1w.v vdl_pri_enc.v vdl_find_next.v vdl_rr_arb.v vdl_dma_addr.v vdl_dma_rd.v vdl_dma_rob.v dma_read_check.sv --top dma_read_check
read: hierarchy -top dma_read_check
read: cutpoint dma_read_check/u_rob.rob_rd_data
write: read_slang -DFORMAL -I. vdl_skid.v vdl_fifo.v vdl_fifo_mark.v vdl_pri_enc.v vdl_rr_arb.v vdl_find_next.v vdl_dma_addr.v vdl_dma_pack.v vdl_dma_wr.v dma_write_check.sv --top dma_write_check
prep
memory_map */*storage
memory_map */*qpn_store
splitcells
opt_clean
opt -fast

[files]
../../rtl/include/vdl_params.vh
../../rtl/include/vdl_wire.vh
../../rtl/include/vdl_regs.vh
../../rtl/include/vdl_host_fmt.vh
../../rtl/include/vdl_ctx.vh
../../rtl/common/vdl_skid.v
../../rtl/common/vdl_fifo.v
../../rtl/common/vdl_fifo_mark.v
../../rtl/common/vdl_ram_1r1w.v
../../rtl/common/vdl_pri_enc.v
../../rtl/common/vdl_find_next.v
../../rtl/common/vdl_rr_arb.v
../../rtl/dma/vdl_dma_addr.v
../../rtl/dma/vdl_dma_rd.v
../../rtl/dma/vdl_dma_rob.v
../../rtl/dma/vdl_dma_pack.v
../../rtl/dma/vdl_dma_wr.v
dma_read_check.sv
dma_write_check.sv
