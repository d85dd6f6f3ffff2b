rtl/common/vdl_ram_1r1w.v
rtl/common/vdl_fifo.v
rtl/common/vdl_fifo_ram.v
formal/fifo/fifo_check.sv
formal/fifo/fifo_sva.sv
formal/fifo/fifo_tb.sv
