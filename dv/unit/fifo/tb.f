rtl/common/vb_fifo.sv
dv/unit/fifo/fifo_harness.sv
dv/unit/fifo/tb_fifo.sv
