# A beat taken while tvalid is low is never used, because beat_valid stays low for it. The
# proof stops at the parser's ports, where vdl_rxp_buf reads beat_data, beat_bytes and
# alloc_chunks only together with beat_valid (its pop, chain, body and flush writes), so the
# wrapper passes them on only then. The CRC unit is a black box, the same in both designs, so
# the proof shows only that its inputs are equal.

[gold]
read -sv -Irtl/include -Irtl/rxp rtl/rxp/vdl_rxp_parse.v

[gate]
read -sv -Irtl/include -Irtl/rxp build/equiv/M14/rtl/rxp/vdl_rxp_parse.v

[script]
read -sv -Irtl/include -Irtl/rxp rtl/common/vdl_pri_enc.v rtl/common/vdl_crc32_64.v
read -sv -Irtl/include -Irtl/rxp dv/mutants/equiv/M14/parse_beat.v
hierarchy -top parse_beat
blackbox vdl_crc32_64
prep -top parse_beat
flatten
select -set keep t:$*dff* %co:+[Q] w:* %i x:* %u
rename -hide w:* @keep %d

# The input beat is proved together with the valid that qualifies it
[match parse_beat]
gold-nomatch u_parse.beat_data
gold-nomatch u_parse.beat_keep
gold-nomatch u_parse.beat_valid

# Wide outputs in one partition each keep the run short
[collect parse_beat]
group frame_info
group prev_tail
group crc_value
group beat

# A beat that differs while its valid is low is overwritten before it is used
[strategy induct]
use sby
depth 3
engine smtbmc
