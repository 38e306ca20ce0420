-f rtl/fft.f
dv/unit/fft/tb_fft.sv
