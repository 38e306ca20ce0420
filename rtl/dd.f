rtl/common/vb_pkg.sv
rtl/dd/vb_dd_pkg.sv
rtl/dd/vb_dd_calc.sv
rtl/dd/vb_dd.sv
