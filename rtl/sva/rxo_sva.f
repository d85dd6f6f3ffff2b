rtl/sva/vdl_rxo_sva.sv
