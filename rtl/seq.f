rtl/common/vb_pkg.sv
rtl/seq/vb_seq_pkg.sv
rtl/seq/vb_seq_tm_mux.sv
rtl/seq/vb_seq_halves.sv
rtl/seq/vb_seq.sv
