rtl/common/vb_pkg.sv
rtl/loops/vb_loops_pkg.sv
rtl/loops/vb_loops_cordic.sv
rtl/loops/vb_loops_pi.sv
rtl/loops/vb_loops_window.sv
rtl/loops/vb_loops_place.sv
rtl/loops/vb_loops_tps.sv
rtl/loops/vb_loops_meas.sv
rtl/loops/vb_loops.sv
