# Bank addressing of the transform engine at 128 points, unbounded (PDR)
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -G N_MAX=128 --top fft_banks vb_pkg.sv vb_fft_pkg.sv vb_fft_ctrl.sv fft_banks.sv
prep -top fft_banks

[files]
../../rtl/common/vb_pkg.sv
../../rtl/fft/vb_fft_pkg.sv
../../rtl/fft/vb_fft_ctrl.sv
fft_banks.sv
