// SQNR run of vb_fft, the unit testbench with its own job list
module tb_fft_sqnr;

  tb_fft u_tb ();

endmodule
