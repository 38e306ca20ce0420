rtl/common/vb_pkg.sv
rtl/common/vb_ram_sp.sv
rtl/common/vb_ram_pool.sv
rtl/pilot/vb_pilot_pkg.sv
rtl/common/vb_sine_pkg.sv
rtl/pilot/vb_cmap.sv
rtl/common/vb_fifo.sv
rtl/pilot/vb_pilot_norm.sv
rtl/pilot/vb_pilot_mult.sv
rtl/pilot/vb_pilot_rot.sv
rtl/pilot/vb_pilot_sincos.sv
rtl/pilot/vb_pilot_meas.sv
rtl/pilot/vb_pilot_ext.sv
rtl/pilot/vb_pilot.sv
