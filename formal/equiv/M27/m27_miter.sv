// Reset-started miter of the reciprocal and its copy with planted fault M27
module m27_miter
  import vb_pkg::*;
  import vb_tapest_pkg::*;
(
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_start,
    input logic signed [KERNEL_W-1:0] i_centre
);

  logic started_r = 1'b0;
  logic gold_ready;
  logic gate_ready;
  logic [RECIP_W-1:0] gold_recip;
  logic [RECIP_W-1:0] gate_recip;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  vb_tapest_recip u_gold (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_start (i_start),
      .i_centre(i_centre),
      .o_ready (gold_ready),
      .o_recip (gold_recip)
  );

  vb_tapest_recip_gate u_gate (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_start (i_start),
      .i_centre(i_centre),
      .o_ready (gate_ready),
      .o_recip (gate_recip)
  );

  // The first cycle is a reset, as after power-up
  assume property (@(posedge i_clk) started_r || !i_rst_n);

  assert property (@(posedge i_clk) !started_r || (gold_ready == gate_ready));
  assert property (@(posedge i_clk) !started_r || (gold_recip == gate_recip));

endmodule
