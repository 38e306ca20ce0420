rtl/common/vb_pkg.sv
rtl/loops/vb_loops_pkg.sv
rtl/loops/vb_loops_window.sv
rtl/loops/vb_loops_place.sv
dv/unit/place/tb_place.sv
