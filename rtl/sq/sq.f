+incdir+rtl/sq
rtl/sq/vdl_sq_main.v
rtl/sq/vdl_sq_marks.v
rtl/sq/vdl_sq_fetch.v
rtl/sq/vdl_sq_prep.v
rtl/sq/vdl_sq_txq.v
rtl/sq/vdl_sq_issue.v
rtl/sq/vdl_sq_rdjob.v
rtl/sq/vdl_sq_cmpl.v
rtl/sq/vdl_sq_retx.v
rtl/sq/vdl_sq.v
