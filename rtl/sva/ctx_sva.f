rtl/sva/vdl_ctx_sva.sv
rtl/sva/vdl_ctx_pool_sva.sv
