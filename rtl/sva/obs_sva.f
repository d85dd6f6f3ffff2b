rtl/sva/vdl_obs_sva.sv
rtl/sva/vdl_obs_bank_sva.sv
