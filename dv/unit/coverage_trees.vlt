`verilator_config
// Every node of the priority encoder and search tree counts a branch, which makes the unit runs
// ten times slower. Their lines and branches come from the common unit testbench instead.
coverage_off -file "*/vdl_pri_enc.v"
coverage_off -file "*/vdl_find_next.v"
