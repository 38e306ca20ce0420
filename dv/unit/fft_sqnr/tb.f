-f rtl/fft.f
dv/unit/fft/tb_fft.sv
dv/unit/fft_sqnr/tb_fft_sqnr.sv
