rtl/sva/vdl_rxo_sva.sv
rtl/sva/vdl_rxo_rwqe_sva.sv
rtl/sva/vdl_rxo_ingress_sva.sv
rtl/sva/vdl_rxo_hold_sva.sv
