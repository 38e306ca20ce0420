rtl/common/vb_pkg.sv
rtl/common/vb_ram_sp.sv
rtl/common/vb_ram_1r1w.sv
rtl/fft/vb_fft_pkg.sv
rtl/fft/vb_fft_twiddle_rom.sv
rtl/fft/vb_fft_twiddle.sv
rtl/fft/vb_fft_sbuf.sv
rtl/fft/vb_fft_tmem.sv
rtl/fft/vb_fft_ctrl.sv
rtl/fft/vb_fft_bfly.sv
rtl/fft/vb_fft.sv
