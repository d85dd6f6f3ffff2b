rtl/host/vdl_host_axil.v
rtl/host/vdl_host_regs.v
rtl/host/vdl_host_cmd.v
rtl/host/vdl_host_cq.v
rtl/host/vdl_host.v
