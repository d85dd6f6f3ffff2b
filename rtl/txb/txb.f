+incdir+rtl/txb
rtl/txb/vdl_txb_hdr.v
rtl/txb/vdl_txb_merge.v
rtl/txb/vdl_txb.v
