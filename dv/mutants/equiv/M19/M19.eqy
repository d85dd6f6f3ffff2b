# Only the low bits of first_len_s2 are used, and the mutant changes bit 21 and up

[gold]
read -sv -Irtl/include -Irtl/mpt rtl/common/vdl_fifo.v rtl/common/vdl_pri_enc.v rtl/mpt/vdl_mpt_cache.v rtl/mpt/vdl_mpt_miss.v rtl/mpt/vdl_mpt_lines.v rtl/mpt/vdl_mpt.v

[gate]
read -sv -Irtl/include -Irtl/mpt rtl/common/vdl_fifo.v rtl/common/vdl_pri_enc.v rtl/mpt/vdl_mpt_cache.v rtl/mpt/vdl_mpt_miss.v rtl/mpt/vdl_mpt_lines.v build/equiv/M19/rtl/mpt/vdl_mpt.v

[script]
read -sv dv/mutants/equiv/ram_1r1w.v
read_verilog -lib dv/mutants/equiv/ram_array.v
hierarchy -top vdl_mpt
blackbox vdl_mpt_cache vdl_mpt_miss vdl_mpt_lines
prep -top vdl_mpt
flatten
select -set keep t:$*dff* %co:+[Q] w:* %i x:* %u
rename -hide w:* @keep %d

# Induction settles the untouched registers quickly, and PDR finds the invariants of the rest
[strategy induct]
use sby
depth 2
engine smtbmc

[strategy pdr]
use sby
engine abc pdr
