# cfg_done is high only in the first cycle after reset, when the command block is idle and
# no setup is requested, so neither side acts on it

[gold]
read -sv -Irtl/include -Irtl/host rtl/host/vdl_host_cq.v

[gate]
read -sv -Irtl/include -Irtl/host build/equiv/M17/rtl/host/vdl_host_cq.v

[script]
read -sv -Irtl/include -Irtl/host rtl/common/vdl_fifo.v rtl/common/vdl_rr_arb.v rtl/common/vdl_pri_enc.v rtl/common/vdl_find_next.v
read -sv -Irtl/include -Irtl/host rtl/host/vdl_host_axil.v rtl/host/vdl_host_regs.v rtl/host/vdl_host_cmd.v rtl/host/vdl_host.v
read -sv dv/mutants/equiv/ram_1r1w.v
read_verilog -lib dv/mutants/equiv/ram_array.v
hierarchy -top vdl_host
blackbox vdl_host_axil vdl_host_regs
prep -top vdl_host
flatten
select -set keep t:$*dff* %co:+[Q] w:* %i x:* %u
rename -hide w:* @keep %d

# The setup handshake is proved together with the command state that drives it
[match vdl_host]
gold-nomatch *cfg_done
gold-nomatch *cfg_valid
gold-nomatch u_cmd.state
gold-nomatch u_cmd.busy
gold-nomatch u_cmd.status

# Wide outputs in one partition each keep the run short
[collect vdl_host]
group host_qp_wr_arg
group host_dma_cw_data
group host_mpt_wr_arg
group host_ctx_req_arg
group irq_cq
group host_dma_cw_addr
group u_cmd.args*

# Induction settles the untouched registers quickly, and PDR finds the invariants of the rest
[strategy induct]
use sby
depth 2
engine smtbmc

[strategy pdr]
use sby
engine abc pdr
