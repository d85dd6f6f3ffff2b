rtl/sva/vdl_sched_sva.sv
rtl/sva/vdl_sched_deficit_sva.sv
