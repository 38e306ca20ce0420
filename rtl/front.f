rtl/common/vb_pkg.sv
rtl/common/vb_ram_sp.sv
rtl/common/vb_ram_1r1w.sv
rtl/common/vb_sine_pkg.sv
rtl/front/vb_atan_table_pkg.sv
rtl/front/vb_farrow_coef_pkg.sv
rtl/front/vb_farrow.sv
rtl/front/vb_nco.sv
rtl/front/vb_ingress.sv
rtl/front/vb_giatan.sv
rtl/front/vb_giratio.sv
rtl/front/vb_gicorr.sv
rtl/front/vb_gisync.sv
