rtl/common/vb_pkg.sv
rtl/seq/vb_seq_pkg.sv
rtl/tapest/vb_tapest_pkg.sv
rtl/tapest/vb_tapest_mul.sv
rtl/tapest/vb_tapest_recip.sv
rtl/tapest/vb_tapest_scan.sv
rtl/tapest/vb_tapest_update.sv
rtl/tapest/vb_tapest_vector.sv
rtl/tapest/vb_tapest_guard.sv
rtl/tapest/vb_tapest.sv
