[tasks]
flops
ram

[options]
mode prove

[engines]
abc pdr

[script]
flops: read_slang -DFORMAL vdl_fifo.v fifo_check.sv --top fifo_check -G RAM=0 -G WIDTH=4 -G DEPTH=4 -G ADDR_W=2
ram: read_slang -DFORMAL vdl_ram_1r1w.v vdl_fifo.v vdl_fifo_ram.v fifo_check.sv --top fifo_check -G RAM=1 -G WIDTH=4 -G DEPTH=8 -G ADDR_W=3
prep -top fifo_check

[files]
../../rtl/common/vdl_ram_1r1w.v
../../rtl/common/vdl_fifo.v
../../rtl/common/vdl_fifo_ram.v
fifo_check.sv
