rtl/common/vb_pkg.sv
rtl/common/vb_sine_pkg.sv
rtl/seq/vb_seq_pkg.sv
rtl/tint/vb_tint_pkg.sv
rtl/tapest/vb_tapest_pkg.sv
rtl/common/vb_ram_1r1w.sv
rtl/tint/vb_rotate.sv
rtl/tapest/vb_tapest_mul.sv
rtl/tapest/vb_tapest_recip.sv
rtl/tapest/vb_tapest_scan.sv
rtl/tapest/vb_tapest_update.sv
rtl/tapest/vb_tapest_vector.sv
rtl/tapest/vb_tapest_guard.sv
rtl/tapest/vb_tapest.sv
rtl/tapest/vb_tapest_pilot_ls.sv
