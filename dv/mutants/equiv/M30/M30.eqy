# event_qpn_s1 reaches the tables and the release only together with a valid, which is low
# after reset. The proof stops at the pacer's ports, where vdl_sched reads release_qpn only
# while release_valid is high (its held_vec clear), so the wrapper passes it on only then.

[gold]
read -sv -Ibuild/equiv/M30/base/include -Ibuild/equiv/M30/base/sched build/equiv/M30/base/sched/vdl_sched_pacer.v

[gate]
read -sv -Ibuild/equiv/M30/base/include -Ibuild/equiv/M30/base/sched build/equiv/M30/rtl/sched/vdl_sched_pacer.v

[script]
read -sv -Ibuild/equiv/M30/base/include build/equiv/M30/base/common/vdl_fifo.v dv/mutants/equiv/ram_1r1w.v
read -sv -Ibuild/equiv/M30/base/include dv/mutants/equiv/M30/pacer_release.v
read_verilog -lib dv/mutants/equiv/ram_array.v
hierarchy -top pacer_release
prep -top pacer_release
flatten
select -set keep t:$*dff* %co:+[Q] w:* %i x:* %u
rename -hide w:* @keep %d

# The QPN pipe is proved together with the valids that qualify it
[match pacer_release]
gold-nomatch u_pacer.event_valid_s1
gold-nomatch u_pacer.event_qpn_s1
gold-nomatch u_pacer.event_valid_s2
gold-nomatch u_pacer.event_qpn_s2
gold-nomatch u_pacer.release_valid
gold-nomatch u_pacer.release_qpn

# The valid and the QPN of the release in one partition, so that the valid is not cut, and
# the wheel lists in one partition each
[collect pacer_release]
group release
group u_pacer.slot_head*
group u_pacer.slot_tail*

# A QPN that differs while its valid is low is gone three cycles later
[strategy induct]
use sby
depth 4
engine smtbmc
