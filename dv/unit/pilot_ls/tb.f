rtl/common/vb_pkg.sv
rtl/common/vb_sine_pkg.sv
rtl/tint/vb_tint_pkg.sv
rtl/tapest/vb_tapest_pkg.sv
rtl/common/vb_ram_1r1w.sv
rtl/tint/vb_rotate.sv
rtl/tapest/vb_tapest_pilot_ls.sv
dv/unit/pilot_ls/tb_pilot_ls.sv
