[tasks]
resets
steady

[options]
mode bmc
resets: depth 30
steady: depth 45
multiclock on

[engines]
smtbmc bitwuzla

[script]
read_verilog -formal step_history.v
resets: read_slang -DFORMAL -I. vdl_sync.v vdl_obs_tap.v vdl_obs_snap.v obs_snap_check.sv --top obs_snap_check
steady: read_slang -DFORMAL -DOBS_CORE_RESET_AT_START -I. vdl_sync.v vdl_obs_tap.v vdl_obs_snap.v obs_snap_check.sv --top obs_snap_check
prep -top obs_snap_check

[files]
../../rtl/include/vdl_params.vh
../../rtl/common/vdl_sync.v
../../rtl/obs/vdl_obs_tap.v
../../rtl/obs/vdl_obs_snap.v
step_history.v
obs_snap_check.sv
