rtl/sva/vdl_loss_sva.sv
