# Order, last flag and completion of every transfer at 64 and 32 points,
# bounded at 46 cycles from reset
[options]
mode bmc
depth 46

[engines]
abc bmc3

[script]
read_slang -DSYNTHESIS -DORDER --top out_order vb_pkg.sv vb_eq_pkg.sv vb_eq_tables_pkg.sv vb_cmap.sv vb_eq_recip.sv vb_eq_log2.sv vb_fifo.sv vb_eq_dp.sv vb_eq_stats.sv vb_eq.sv out_order.sv
prep -top out_order

[files]
../../rtl/common/vb_pkg.sv
../../rtl/eq/vb_eq_pkg.sv
../../rtl/eq/vb_eq_tables_pkg.sv
../../rtl/pilot/vb_cmap.sv
../../rtl/eq/vb_eq_recip.sv
../../rtl/eq/vb_eq_log2.sv
../../rtl/common/vb_fifo.sv
../../rtl/eq/vb_eq_dp.sv
../../rtl/eq/vb_eq_stats.sv
../../rtl/eq/vb_eq.sv
out_order.sv
