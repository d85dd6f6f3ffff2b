# read_left is loaded by every read request before the reader looks at it

[gold]
read -sv -Irtl/include -Irtl/rxp rtl/rxp/vdl_rxp_buf.v

[gate]
read -sv -Irtl/include -Irtl/rxp build/equiv/M15/rtl/rxp/vdl_rxp_buf.v

[script]
read -sv -Irtl/include rtl/common/vdl_fifo.v dv/mutants/equiv/ram_1r1w.v
read_verilog -lib dv/mutants/equiv/ram_array.v
prep -top vdl_rxp_buf
flatten
select -set keep t:$*dff* %co:+[Q] w:* %i x:* %u
rename -hide w:* @keep %d

# The count is proved together with the busy flag that guards it
[match vdl_rxp_buf]
gold-nomatch read_left
gold-nomatch read_busy

# Induction settles the untouched registers quickly, and PDR finds the invariants of the rest
[strategy induct]
use sby
depth 2
engine smtbmc

[strategy pdr]
use sby
engine abc pdr
