# A beat taken while tvalid is low is never used, because beat_valid stays low for it

[gold]
read -sv -Irtl/include -Irtl/rxp rtl/rxp/vdl_rxp_parse.v

[gate]
read -sv -Irtl/include -Irtl/rxp build/equiv/M14/rtl/rxp/vdl_rxp_parse.v

[script]
read -sv -Irtl/include -Irtl/rxp -Irtl/common rtl/common/vdl_fifo.v rtl/common/vdl_fifo_ram.v rtl/common/vdl_pri_enc.v rtl/common/vdl_crc32_64.v
read -sv -Irtl/include -Irtl/rxp rtl/rxp/vdl_rxp_buf.v rtl/rxp/vdl_rxp.v dv/mutants/equiv/ram_1r1w.v
read_verilog -lib dv/mutants/equiv/ram_array.v
prep -top vdl_rxp
flatten
select -set keep t:$*dff* %co:+[Q] w:* %i x:* %u
rename -hide w:* @keep %d

# The input beat is proved together with the valid that qualifies it
[match vdl_rxp]
gold-nomatch u_parse.beat_data
gold-nomatch u_parse.beat_keep
gold-nomatch u_parse.beat_valid

# Induction settles the untouched registers quickly, and PDR finds the invariants of the rest
[strategy induct]
use sby
depth 2
engine smtbmc

[strategy pdr]
use sby
engine abc pdr
