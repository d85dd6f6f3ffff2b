# e1_class is used only with a counted event, and the first one reaches stage 1 a cycle
# after reset, when the register has already been written

[gold]
read -sv -Irtl/include rtl/obs/vdl_obs_bank.v

[gate]
read -sv -Irtl/include build/equiv/M25/rtl/obs/vdl_obs_bank.v

[script]
read -sv -Irtl/include rtl/common/vdl_pri_enc.v dv/mutants/equiv/ram_1r1w.v
read_verilog -lib dv/mutants/equiv/ram_array.v
prep -top vdl_obs_bank
flatten
select -set keep t:$*dff* %co:+[Q] w:* %i x:* %u
rename -hide w:* @keep %d

# The event address pipe is proved together with the enables that qualify each stage
[match vdl_obs_bank]
gold-nomatch e1_class
gold-nomatch e1_count
gold-nomatch e1_bytes_count
gold-nomatch e1_hit
gold-nomatch e2_addr*
gold-nomatch e2_use
gold-nomatch g_ram*bypass_addr
gold-nomatch g_ram*bypass_valid

# Induction settles the untouched registers quickly, and PDR finds the invariants of the rest
[strategy induct]
use sby
depth 2
engine smtbmc

[strategy pdr]
use sby
engine abc pdr
