+incdir+rtl/rxp
rtl/rxp/vdl_rxp_parse.v
rtl/rxp/vdl_rxp_buf.v
rtl/rxp/vdl_rxp.v
