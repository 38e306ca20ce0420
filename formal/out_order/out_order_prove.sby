# Transfers only inside a job, with its tag, and no first-pass output, at 64
# and 32 points, unbounded (PDR)
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS --top out_order vb_pkg.sv vb_eq_pkg.sv vb_eq_tables_pkg.sv vb_cmap.sv vb_eq_recip.sv vb_eq_log2.sv vb_fifo.sv vb_eq_dp.sv vb_eq_stats.sv vb_eq.sv out_order.sv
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
