rtl/common/vb_pkg.sv
rtl/eq/vb_eq_pkg.sv
rtl/eq/vb_eq_tables_pkg.sv
rtl/pilot/vb_cmap.sv
rtl/eq/vb_eq_recip.sv
rtl/eq/vb_eq_log2.sv
rtl/common/vb_fifo.sv
rtl/eq/vb_eq_dp.sv
rtl/eq/vb_eq_stats.sv
rtl/eq/vb_eq.sv
formal/out_order/out_order.sv
dv/unit/out_order/tb_out_order.sv
