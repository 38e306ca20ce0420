# Order, last flag, completion and tags of back-to-back final passes at 64 and
# 32 points, unbounded (k-induction on the harness lemmas). Datapath values and
# the noise and MER unit are cut points, so they are free in every cycle.
[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS --top out_order vb_pkg.sv vb_eq_pkg.sv vb_eq_tables_pkg.sv vb_cmap.sv vb_eq_recip.sv vb_eq_log2.sv vb_fifo.sv vb_eq_dp.sv vb_eq_stats.sv vb_eq.sv out_order.sv
prep -top out_order
cutpoint w:u_eq.u_stats.o_* w:u_eq.u_dp.o_out_decision w:u_eq.u_dp.o_out_h w:u_eq.u_dp.o_out_rel w:u_eq.u_dp.o_out_y w:u_eq.u_dp.o_out_z w:u_eq.u_dp.o_stat_*
opt_clean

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
