-f rtl/sva/common_sva.f
-f rtl/sva/ctx_sva.f
-f rtl/sva/dma_sva.f
-f rtl/sva/host_sva.f
-f rtl/sva/sq_sva.f
-f rtl/sva/sched_sva.f
-f rtl/sva/txb_sva.f
-f rtl/sva/rxp_sva.f
-f rtl/sva/mpt_sva.f
-f rtl/sva/rxo_sva.f
-f rtl/sva/loss_sva.f
-f rtl/sva/tmr_sva.f
-f rtl/sva/obs_sva.f
