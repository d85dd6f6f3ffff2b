rtl/sva/vdl_mpt_sva.sv
