rtl/common/vb_pkg.sv
rtl/common/vb_ram_sp.sv
rtl/common/vb_ram_1r1w.sv
rtl/front/vb_atan_table_pkg.sv
rtl/front/vb_giatan.sv
rtl/front/vb_giratio.sv
rtl/front/vb_gicorr.sv
rtl/front/vb_gisync.sv
dv/unit/gisync/tb_gisync.sv
dv/unit/gisync_echo_long/tb_gisync_echo_long.sv
