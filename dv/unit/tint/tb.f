rtl/common/vb_pkg.sv
rtl/common/vb_ram_sp.sv
rtl/common/vb_ram_pool.sv
rtl/tint/vb_tint_pkg.sv
rtl/common/vb_sine_pkg.sv
rtl/tint/vb_rotate.sv
rtl/common/vb_fifo.sv
rtl/tint/vb_tint_store.sv
rtl/tint/vb_tint_interp.sv
rtl/tint/vb_tint_delay.sv
rtl/tint/vb_tint.sv
dv/unit/tint/tb_tint.sv
