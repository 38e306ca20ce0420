rtl/common/vb_pkg.sv
rtl/common/vb_sine_pkg.sv
rtl/front/vb_farrow_coef_pkg.sv
rtl/front/vb_farrow.sv
rtl/front/vb_nco.sv
rtl/front/vb_ingress.sv
dv/unit/ingress/tb_ingress.sv
