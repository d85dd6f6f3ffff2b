+incdir+rtl/include
rtl/loss/vdl_loss_tick.v
rtl/loss/vdl_loss_rtt.v
rtl/loss/vdl_loss.v
