+incdir+rtl/include
rtl/ctx/vdl_ctx_arb.v
rtl/ctx/vdl_ctx_init.v
rtl/ctx/vdl_ctx_pool.v
rtl/ctx/vdl_ctx_upd_tx.v
rtl/ctx/vdl_ctx_upd_rx.v
rtl/ctx/vdl_ctx_upd_ack.v
rtl/ctx/vdl_ctx_upd_mt.v
rtl/ctx/vdl_ctx.v
