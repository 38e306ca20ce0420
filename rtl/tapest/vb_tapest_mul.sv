// Signed multiplier in two stages, split at the middle of the second operand
module vb_tapest_mul #(
    parameter int A_W = 18,
    parameter int B_W = 18
) (
    input  logic                      i_clk,
    input  logic signed [    A_W-1:0] i_a,
    input  logic signed [    B_W-1:0] i_b,
    output logic signed [A_W+B_W-1:0] o_product
);

  localparam int LOW_W = B_W / 2;
  localparam int HIGH_W = B_W - LOW_W;

  logic signed [A_W+HIGH_W-1:0] high_r;
  logic signed [A_W+LOW_W:0] low_r;

  // Partial products
  always_ff @(posedge i_clk) begin
    high_r <= i_a * $signed(i_b[B_W-1:LOW_W]);
    low_r  <= i_a * $signed({1'b0, i_b[LOW_W-1:0]});
  end

  // Sum
  always_ff @(posedge i_clk) begin
    o_product <= ((A_W + B_W)'(high_r) <<< LOW_W) + (A_W + B_W)'(low_r);
  end

endmodule
