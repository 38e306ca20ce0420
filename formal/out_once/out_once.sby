# One final pass per symbol leaving the data delay, an idle equalizer at every
# start and the output descriptor held through the final pass, unbounded (PDR)
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS --top out_once vb_pkg.sv vb_seq_pkg.sv vb_seq_tm_mux.sv vb_seq_halves.sv vb_seq_delay.sv vb_seq_shadow.sv vb_seq_occ.sv vb_seq_jobs.sv vb_seq_exp.sv vb_seq.sv out_once.sv
prep -top out_once

[files]
../../rtl/common/vb_pkg.sv
../../rtl/seq/vb_seq_pkg.sv
../../rtl/seq/vb_seq_tm_mux.sv
../../rtl/seq/vb_seq_halves.sv
../../rtl/seq/vb_seq_delay.sv
../../rtl/seq/vb_seq_shadow.sv
../../rtl/seq/vb_seq_occ.sv
../../rtl/seq/vb_seq_jobs.sv
../../rtl/seq/vb_seq_exp.sv
../../rtl/seq/vb_seq.sv
out_once.sv
