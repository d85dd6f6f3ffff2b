rtl/sva/vdl_sq_sva.sv
rtl/sva/vdl_sq_queues_sva.sv
rtl/sva/vdl_sq_retx_sva.sv
rtl/sva/vdl_sq_rdjob_sva.sv
rtl/sva/vdl_sq_issue_sva.sv
rtl/sva/vdl_sq_txq_sva.sv
rtl/sva/vdl_sq_rdrow_sva.sv
rtl/sva/vdl_sq_cmpl_sva.sv
rtl/sva/vdl_sq_setup_sva.sv
rtl/sva/vdl_sq_stale_sva.sv
