rtl/sva/vdl_sched_sva.sv
