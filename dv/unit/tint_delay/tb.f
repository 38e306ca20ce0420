rtl/common/vb_pkg.sv
rtl/common/vb_ram_sp.sv
rtl/common/vb_ram_pool.sv
rtl/common/vb_fifo.sv
rtl/tint/vb_tint_delay.sv
dv/unit/tint_delay/tb_tint_delay.sv
