rtl/common/vb_pkg.sv
rtl/seq/vb_seq_pkg.sv
rtl/seq/vb_seq_tm_mux.sv
rtl/seq/vb_seq_halves.sv
rtl/seq/vb_seq_delay.sv
rtl/seq/vb_seq_shadow.sv
rtl/seq/vb_seq_occ.sv
rtl/seq/vb_seq_jobs.sv
rtl/seq/vb_seq_exp.sv
rtl/seq/vb_seq.sv
dv/unit/seq/tb_seq.sv
