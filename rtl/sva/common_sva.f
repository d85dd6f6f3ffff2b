rtl/sva/vdl_fifo_sva.sv
rtl/sva/vdl_fifo_mark_sva.sv
rtl/sva/vdl_fifo_ram_sva.sv
rtl/sva/vdl_skid_sva.sv
rtl/sva/vdl_crc32_64_sva.sv
rtl/sva/vdl_rr_arb_sva.sv
