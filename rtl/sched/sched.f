rtl/sched/vdl_sched_search.v
rtl/sched/vdl_sched_deficit.v
rtl/sched/vdl_sched_pacer.v
rtl/sched/vdl_sched.v
