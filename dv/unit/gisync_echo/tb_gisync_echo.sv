// vb_gisync with a strong late echo
module tb_gisync_echo;

  tb_gisync #(.NUM_BRANCHES(1)) u_tb ();

endmodule
