# cfg_done is high only in the first cycle after reset, when the command block is idle and
# no setup is requested, so neither side acts on it. The argument does not depend on the
# number of QPs or CQs, so the proof runs with 16 QPs and 4 CQs (the sizes file).

[gold]
read -sv -Ibuild/equiv/M17/base/include -Ibuild/equiv/M17/base/host build/equiv/M17/base/host/vdl_host_cq.v

[gate]
read -sv -Ibuild/equiv/M17/base/include -Ibuild/equiv/M17/base/host build/equiv/M17/rtl/host/vdl_host_cq.v

[script]
read -sv -Ibuild/equiv/M17/base/include -Ibuild/equiv/M17/base/host build/equiv/M17/base/common/vdl_fifo.v build/equiv/M17/base/common/vdl_fifo_mark.v build/equiv/M17/base/common/vdl_rr_arb.v build/equiv/M17/base/common/vdl_pri_enc.v build/equiv/M17/base/common/vdl_find_next.v
read -sv -Ibuild/equiv/M17/base/include -Ibuild/equiv/M17/base/host build/equiv/M17/base/host/vdl_host_axil.v build/equiv/M17/base/host/vdl_host_regs.v build/equiv/M17/base/host/vdl_host_cmd.v build/equiv/M17/base/host/vdl_host.v
read -sv dv/mutants/equiv/ram_1r1w.v
read_verilog -lib dv/mutants/equiv/ram_array.v
hierarchy -top vdl_host
blackbox vdl_host_axil vdl_host_regs
prep -top vdl_host
flatten
select -set keep t:$*dff* %co:+[Q] w:* %i x:* %u
rename -hide w:* @keep %d

[match vdl_host]
gold-nomatch *cfg_done

# Everything that reads cfg_done is proved in one partition, so that a done flag that
# differs is seen in the setup it would start
[collect vdl_host]
group /u_cq\.(g_cq.*|u_ring\.array_.*)|u_cmd\.(state|busy|status|cq_cfg_valid)/
group host_qp_wr_arg
group host_dma_cw_data
group host_mpt_wr_arg
group host_ctx_req_arg
group irq_cq
group host_dma_cw_addr
group u_cmd.args*

# A done flag that differs is gone the next cycle, or shows in that partition
[strategy induct]
use sby
depth 3
engine smtbmc
