`verilator_config
// The class deficits are read by the testbench
public_flat_rd -module "vdl_sched" -var "deficit"
