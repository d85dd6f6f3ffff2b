rtl/sva/vdl_txb_sva.sv
rtl/sva/vdl_txb_merge_sva.sv
