# Bank addressing of the transform engine at 64 points, unbounded (PDR)
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -G N_MAX=64 --top fft_banks vb_pkg.sv vb_fft_pkg.sv vb_fft_ctrl.sv fft_banks.sv
prep -top fft_banks

[files]
../../rtl/common/vb_pkg.sv
../../rtl/fft/vb_fft_pkg.sv
../../rtl/fft/vb_fft_ctrl.sv
fft_banks.sv
