+incdir+rtl/rxo
rtl/rxo/vdl_rxo_qp.v
rtl/rxo/vdl_rxo_hold.v
rtl/rxo/vdl_rxo_ingress.v
rtl/rxo/vdl_rxo_rwqe.v
rtl/rxo/vdl_rxo_op.v
rtl/rxo/vdl_rxo_place.v
rtl/rxo/vdl_rxo_data.v
rtl/rxo/vdl_rxo_cmpl.v
rtl/rxo/vdl_rxo_rdjob.v
rtl/rxo/vdl_rxo.v
