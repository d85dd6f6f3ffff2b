`verilator_config
// Coverage build of the two-instance testbench

// The search trees of vdl_pri_enc turn every node's conditional into a counted branch, which
// made the whole run eight times slower. Its lines and branches are counted from the
// pri_enc and find_next cases of the common unit testbench instead.
coverage_off -file "*rtl/common/vdl_pri_enc.v"
