+incdir+rtl/include
rtl/common/vdl_sync.v
rtl/obs/vdl_obs_tap.v
rtl/obs/vdl_obs_snap.v
formal/obs_snap/obs_snap_check.sv
formal/obs_snap/obs_snap_sva.sv
formal/obs_snap/obs_snap_tb.sv
