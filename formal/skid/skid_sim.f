rtl/common/vdl_skid.v
formal/skid/skid_check.sv
formal/skid/skid_sva.sv
formal/skid/skid_tb.sv
