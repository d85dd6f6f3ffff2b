# read_left is loaded by every read request before the reader looks at it. The argument does not
# depend on the number of buffer chunks, so the proof runs with 32 (the sizes file).

[gold]
read -sv -Ibuild/equiv/M15/base/include -Ibuild/equiv/M15/base/rxp build/equiv/M15/base/rxp/vdl_rxp_buf.v

[gate]
read -sv -Ibuild/equiv/M15/base/include -Ibuild/equiv/M15/base/rxp build/equiv/M15/rtl/rxp/vdl_rxp_buf.v

[script]
read -sv -Ibuild/equiv/M15/base/include build/equiv/M15/base/common/vdl_fifo.v dv/mutants/equiv/ram_1r1w.v
read_verilog -lib dv/mutants/equiv/ram_array.v
prep -top vdl_rxp_buf
flatten
select -set keep t:$*dff* %co:+[Q] w:* %i x:* %u
rename -hide w:* @keep %d

# The count is proved together with the busy flag that guards it
[match vdl_rxp_buf]
gold-nomatch read_left
gold-nomatch read_busy

# Wide data in one partition each keep the run short
[collect vdl_rxp_buf]
group rxp_rxo_data
group wr_data
group flush_data


# Induction settles the untouched registers quickly, and PDR finds the invariants of the rest
[strategy induct]
use sby
depth 2
engine smtbmc

[strategy pdr]
use sby
engine abc pdr
