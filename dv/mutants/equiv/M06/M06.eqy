# burst_left_m1 is reloaded by every command before the first beat that carries its value

[gold]
read -sv -Irtl/include rtl/common/vdl_skid.v rtl/dma/vdl_dma_pack.v

[gate]
read -sv -Irtl/include rtl/common/vdl_skid.v build/equiv/M06/rtl/dma/vdl_dma_pack.v

[script]
prep -top vdl_dma_pack
flatten

# The burst count, and the output slice up to the valid that qualifies it, are proved as a whole
[match vdl_dma_pack]
gold-nomatch burst_left_m1
gold-nomatch active
gold-nomatch emit
gold-nomatch load
gold-nomatch u_w.in_valid
gold-nomatch u_w.in_data
gold-nomatch u_w.push
gold-nomatch u_w.skid_valid
gold-nomatch u_w.skid_data
gold-nomatch u_w.out_data
gold-nomatch skid_out_data
gold-nomatch skid_out_valid
gold-nomatch u_w.out_valid
gold-nomatch doubled
gold-nomatch low_bits
gold-nomatch rotated

[partition vdl_dma_pack]
amend w_valid w_last
amend w_valid w_strb
amend w_valid w_data

# Induction settles the untouched registers quickly, and PDR finds the invariants of the rest
[strategy induct]
use sby
depth 2
engine smtbmc

[strategy pdr]
use sby
engine abc pdr
