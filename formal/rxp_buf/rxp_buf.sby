[options]
mode bmc
depth 11

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -I. vdl_fifo.v vdl_ram_1r1w.v vdl_rxp_buf.v rxp_buf_check.sv --top rxp_buf_check
hierarchy -top rxp_buf_check
cutpoint rxp_buf_check/dut.ram_rd_data
prep -top rxp_buf_check

[files]
../../rtl/include/vdl_params.vh
../../rtl/include/vdl_wire.vh
../../rtl/include/vdl_regs.vh
../../rtl/include/vdl_host_fmt.vh
../../rtl/include/vdl_ctx.vh
../../rtl/rxp/vdl_rxp_info.vh
../../rtl/common/vdl_fifo.v
../../rtl/common/vdl_ram_1r1w.v
../../rtl/rxp/vdl_rxp_buf.v
rxp_buf_check.sv
