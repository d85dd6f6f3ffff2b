# The extra reads happen only while the scanner is idle, and every word the scanner takes
# comes from the read made in the cycle it left idle

[gold]
read -sv -Irtl/include -Irtl/rxo rtl/common/vdl_fifo.v rtl/rxo/vdl_rxo_qp.v rtl/rxo/vdl_rxo_cmpl.v rtl/rxo/vdl_rxo.v

[gate]
read -sv -Irtl/include -Irtl/rxo rtl/common/vdl_fifo.v rtl/rxo/vdl_rxo_qp.v build/equiv/M08/rtl/rxo/vdl_rxo_cmpl.v rtl/rxo/vdl_rxo.v

[script]
read -sv -Irtl/include -Irtl/rxo rtl/common/vdl_skid.v rtl/common/vdl_pri_enc.v rtl/common/vdl_find_next.v rtl/common/vdl_rr_arb.v
read -sv -Irtl/include -Irtl/rxo rtl/rxo/vdl_rxo_ingress.v rtl/rxo/vdl_rxo_rwqe.v rtl/rxo/vdl_rxo_op.v rtl/rxo/vdl_rxo_place.v rtl/rxo/vdl_rxo_data.v rtl/rxo/vdl_rxo_rdjob.v
read -sv dv/mutants/equiv/ram_1r1w.v
read_verilog -lib dv/mutants/equiv/ram_array.v
hierarchy -top vdl_rxo
blackbox vdl_rxo_ingress vdl_rxo_rwqe vdl_rxo_op vdl_rxo_place vdl_rxo_data vdl_rxo_rdjob
prep -top vdl_rxo
flatten
select -set keep t:$*dff* %co:+[Q] w:* %i x:* %u
rename -hide w:* @keep %d

# The read registers of the three tables are proved together with the scanner state
[match vdl_rxo]
gold-nomatch u_cmpl.state
gold-nomatch u_cmpl.u_ci.rd_data
gold-nomatch u_qp.u_flush_basic.rd_data
gold-nomatch u_qp.u_flush_pi.rd_data

# Induction settles the untouched registers quickly, and PDR finds the invariants of the rest
[strategy induct]
use sby
depth 2
engine smtbmc

[strategy pdr]
use sby
engine abc pdr
