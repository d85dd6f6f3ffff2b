[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL vdl_skid.v skid_check.sv --top skid_check -G WIDTH=4
prep -top skid_check

[files]
../../rtl/common/vdl_skid.v
skid_check.sv
