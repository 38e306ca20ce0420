// vb_gisync with a strong echo late in the guard
module tb_gisync_echo_long;

  tb_gisync #(.NUM_BRANCHES(1)) u_tb ();

endmodule
