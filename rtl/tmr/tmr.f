+incdir+rtl/include
rtl/tmr/vdl_tmr_walk.v
rtl/tmr/vdl_tmr_wheel.v
rtl/tmr/vdl_tmr.v
