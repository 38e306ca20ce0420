rtl/common/vb_pkg.sv
rtl/tint/vb_tint_pkg.sv
rtl/common/vb_sine_pkg.sv
rtl/tint/vb_rotate.sv
rtl/fint/vb_fint_filter.sv
rtl/fint/vb_fint.sv
