rtl/sva/vdl_host_sva.sv
rtl/sva/vdl_host_cq_sva.sv
