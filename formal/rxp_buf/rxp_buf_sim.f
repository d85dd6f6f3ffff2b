+incdir+rtl/include
+incdir+rtl/rxp
rtl/common/vdl_fifo.v
rtl/common/vdl_ram_1r1w.v
rtl/rxp/vdl_rxp_buf.v
formal/rxp_buf/rxp_buf_check.sv
formal/rxp_buf/rxp_buf_sva.sv
formal/rxp_buf/rxp_buf_tb.sv
