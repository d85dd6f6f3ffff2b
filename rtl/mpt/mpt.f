rtl/mpt/vdl_mpt_cache.v
rtl/mpt/vdl_mpt_miss.v
rtl/mpt/vdl_mpt_lines.v
rtl/mpt/vdl_mpt.v
