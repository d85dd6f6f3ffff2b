rtl/sva/vdl_rxp_sva.sv
rtl/sva/vdl_rxp_buf_sva.sv
