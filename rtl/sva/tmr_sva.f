rtl/sva/vdl_tmr_sva.sv
rtl/sva/vdl_tmr_wheel_sva.sv
rtl/sva/vdl_tmr_walk_sva.sv
