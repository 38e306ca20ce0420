// vb_gisync with two branches summed
module tb_gisync2;

  tb_gisync #(.NUM_BRANCHES(2)) u_tb ();

endmodule
