# The extra reads happen only while the scanner is idle, and every word the scanner takes
# comes from the read made in the cycle it left idle. The argument does not depend on the
# number of QPs or completion records, so the proof runs with 16 QPs and 8 records (the
# sizes file).

[gold]
read -sv -Ibuild/equiv/M08/base/include -Ibuild/equiv/M08/base/rxo build/equiv/M08/base/common/vdl_fifo.v build/equiv/M08/base/rxo/vdl_rxo_qp.v build/equiv/M08/base/rxo/vdl_rxo_cmpl.v build/equiv/M08/base/rxo/vdl_rxo.v

[gate]
read -sv -Ibuild/equiv/M08/base/include -Ibuild/equiv/M08/base/rxo build/equiv/M08/base/common/vdl_fifo.v build/equiv/M08/base/rxo/vdl_rxo_qp.v build/equiv/M08/rtl/rxo/vdl_rxo_cmpl.v build/equiv/M08/base/rxo/vdl_rxo.v

[script]
read -sv -Ibuild/equiv/M08/base/include -Ibuild/equiv/M08/base/rxo build/equiv/M08/base/common/vdl_skid.v build/equiv/M08/base/common/vdl_pri_enc.v build/equiv/M08/base/common/vdl_find_next.v build/equiv/M08/base/common/vdl_rr_arb.v
read -sv -Ibuild/equiv/M08/base/include -Ibuild/equiv/M08/base/rxo build/equiv/M08/base/rxo/vdl_rxo_ingress.v build/equiv/M08/base/rxo/vdl_rxo_rwqe.v build/equiv/M08/base/rxo/vdl_rxo_op.v build/equiv/M08/base/rxo/vdl_rxo_place.v build/equiv/M08/base/rxo/vdl_rxo_data.v build/equiv/M08/base/rxo/vdl_rxo_rdjob.v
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

# Everything the scanner state drives is proved in one partition, where the state is not
# cut. The CQE outputs go in one partition to keep the run short.
[collect vdl_rxo]
group /u_cmpl\.(rec_busy|rec_armed|drained_.*|cqe_.*|scan_.*|u_ci\..*|u_head_ci\..*|u_events\.(count|in_ready|out_valid|read_ptr))|u_qp\.drain_due/
group /rxo_host_cqe_.*/

# Induction settles the untouched registers quickly. In the scanner partition a state that
# differs can stay unseen for any number of cycles, so PDR finds the invariant there.
[strategy induct]
use sby
depth 3
engine smtbmc

[strategy pdr]
use sby
engine abc pdr
