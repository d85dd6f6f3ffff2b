+incdir+rtl/include
-f rtl/common.f
-f rtl/ctx/ctx.f
-f rtl/dma/dma.f
-f rtl/host/host.f
-f rtl/sq/sq.f
-f rtl/sched/sched.f
-f rtl/txb/txb.f
-f rtl/rxp/rxp.f
-f rtl/mpt/mpt.f
-f rtl/rxo/rxo.f
-f rtl/loss/loss.f
-f rtl/tmr/tmr.f
-f rtl/obs/obs.f
rtl/vdl_top.v
