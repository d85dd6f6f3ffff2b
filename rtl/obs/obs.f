rtl/obs/vdl_obs_bank.v
rtl/obs/vdl_obs_snap.v
rtl/obs/vdl_obs_tap.v
rtl/obs/vdl_obs.v
