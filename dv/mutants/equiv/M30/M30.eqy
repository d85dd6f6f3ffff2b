# event_qpn_s1 reaches the tables only together with event_valid_s1, which is low after reset

[gold]
read -sv -Irtl/include -Irtl/sched rtl/sched/vdl_sched_pacer.v

[gate]
read -sv -Irtl/include -Irtl/sched build/equiv/M30/rtl/sched/vdl_sched_pacer.v

[script]
read -sv -Irtl/include -Irtl/sched rtl/common/vdl_fifo.v rtl/common/vdl_pri_enc.v rtl/common/vdl_find_next.v
read -sv -Irtl/include -Irtl/sched rtl/sched/vdl_sched_search.v rtl/sched/vdl_sched.v dv/mutants/equiv/ram_1r1w.v
read_verilog -lib dv/mutants/equiv/ram_array.v
prep -top vdl_sched
flatten
select -set keep t:$*dff* %co:+[Q] w:* %i x:* %u
rename -hide w:* @keep %d

# The event pipe is proved together with the valids that qualify it
[match vdl_sched]
gold-nomatch u_pacer.event_valid_s1
gold-nomatch u_pacer.event_qpn_s1
gold-nomatch u_pacer.event_valid_s2
gold-nomatch u_pacer.event_qpn_s2
gold-nomatch u_pacer.release_valid
gold-nomatch u_pacer.release_qpn

[collect vdl_sched]
group u_pacer.slot_tail*
group u_pacer.slot_head*

# Induction settles the untouched registers quickly, and PDR finds the invariants of the rest
[strategy induct]
use sby
depth 2
engine smtbmc

[strategy pdr]
use sby
engine abc pdr
