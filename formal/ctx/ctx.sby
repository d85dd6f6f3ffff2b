[tasks]
hazard
pool

[options]
mode prove
hazard: depth 12
pool: depth 12

[engines]
smtbmc bitwuzla

[script]
hazard: read_slang -DFORMAL -I. vdl_ram_1r1w.v vdl_pri_enc.v vdl_find_next.v vdl_rr_arb.v vdl_ctx_arb.v vdl_ctx_init.v vdl_ctx_pool.v vdl_ctx_upd_tx.v vdl_ctx_upd_rx.v vdl_ctx_upd_ack.v vdl_ctx_upd_mt.v vdl_ctx.v ctx_check.sv --top ctx_check
pool: read_slang -DFORMAL -DCTX_OWNERSHIP -I. vdl_ram_1r1w.v vdl_pri_enc.v vdl_find_next.v vdl_rr_arb.v vdl_ctx_arb.v vdl_ctx_init.v vdl_ctx_pool.v vdl_ctx_upd_tx.v vdl_ctx_upd_rx.v vdl_ctx_upd_ack.v vdl_ctx_upd_mt.v vdl_ctx.v ctx_check.sv --top ctx_check
hierarchy -top ctx_check
cutpoint ctx_check/dut.init_done ctx_check/dut.init_wr_en ctx_check/dut.init_wr_addr
cutpoint ctx_check/dut.drain_valid ctx_check/dut.drain_qpn
cutpoint ctx_check/dut.ram_entry_s2 ctx_check/dut.u_pool.ram_even ctx_check/dut.u_pool.ram_odd
hazard: cutpoint ctx_check/dut.tx_entry_s4 ctx_check/dut.tx_res_s4 ctx_check/dut.tx_ok_s4 ctx_check/dut.rx_entry_s4 ctx_check/dut.rx_res_s4 ctx_check/dut.rx_ok_s4
hazard: cutpoint ctx_check/dut.ack_entry_s4 ctx_check/dut.ack_res_s4 ctx_check/dut.ack_ok_s4 ctx_check/dut.mt_entry_s4 ctx_check/dut.mt_res_s4 ctx_check/dut.mt_ok_s4
hazard: cutpoint ctx_check/dut.alloc_en_s4 ctx_check/dut.alloc_bank_s4 ctx_check/dut.pool_wr_en_s4 ctx_check/dut.pool_wr_bank_s4 ctx_check/dut.pool_wr_index_s4 ctx_check/dut.pool_wr_data_s4 ctx_check/dut.pool_wr_end_s4 ctx_check/dut.end_counts_s4
prep -top ctx_check

[files]
../../rtl/include/vdl_params.vh
../../rtl/include/vdl_wire.vh
../../rtl/include/vdl_regs.vh
../../rtl/include/vdl_host_fmt.vh
../../rtl/include/vdl_ctx.vh
../../rtl/common/vdl_ram_1r1w.v
../../rtl/common/vdl_pri_enc.v
../../rtl/common/vdl_find_next.v
../../rtl/common/vdl_rr_arb.v
../../rtl/ctx/vdl_ctx_arb.v
../../rtl/ctx/vdl_ctx_init.v
../../rtl/ctx/vdl_ctx_pool.v
../../rtl/ctx/vdl_ctx_upd_tx.v
../../rtl/ctx/vdl_ctx_upd_rx.v
../../rtl/ctx/vdl_ctx_upd_ack.v
../../rtl/ctx/vdl_ctx_upd_mt.v
../../rtl/ctx/vdl_ctx.v
ctx_check.sv
