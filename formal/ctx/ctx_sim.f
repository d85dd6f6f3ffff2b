+incdir+rtl/include
rtl/common/vdl_ram_1r1w.v
rtl/common/vdl_pri_enc.v
rtl/common/vdl_find_next.v
rtl/common/vdl_rr_arb.v
rtl/ctx/vdl_ctx_arb.v
rtl/ctx/vdl_ctx_init.v
rtl/ctx/vdl_ctx_pool.v
rtl/ctx/vdl_ctx_upd_tx.v
rtl/ctx/vdl_ctx_upd_rx.v
rtl/ctx/vdl_ctx_upd_ack.v
rtl/ctx/vdl_ctx_upd_mt.v
rtl/ctx/vdl_ctx.v
formal/ctx/ctx_check.sv
formal/ctx/ctx_sva.sv
formal/ctx/ctx_tb.sv
