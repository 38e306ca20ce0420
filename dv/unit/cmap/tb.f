rtl/common/vb_pkg.sv
rtl/pilot/vb_cmap.sv
dv/unit/cmap/tb_cmap.sv
