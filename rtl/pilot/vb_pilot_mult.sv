// Signed multiply in two register stages, split on the low half of the second operand
module vb_pilot_mult #(
    parameter int A_W = 18,
    parameter int B_W = 18,
    localparam int LOW_W = B_W / 2,
    localparam int PRODUCT_W = A_W + B_W
) (
    input  logic                        i_clk,
    input  logic signed [      A_W-1:0] i_a,
    input  logic signed [      B_W-1:0] i_b,
    output logic signed [PRODUCT_W-1:0] o_product
);

  localparam int LOW_PRODUCT_W = A_W + LOW_W + 1;
  localparam int HIGH_PRODUCT_W = PRODUCT_W - LOW_W;

  logic signed [           A_W-1:0] b_low;
  logic signed [           A_W-1:0] b_high;
  logic signed [ LOW_PRODUCT_W-1:0] low_r;
  logic signed [HIGH_PRODUCT_W-1:0] high_r;
  logic signed [     PRODUCT_W-1:0] product_r;

  // Both halves widened to the first operand so the multipliers see equal widths
  assign b_low  = A_W'($signed({1'b0, i_b[LOW_W-1:0]}));
  assign b_high = A_W'($signed(i_b[B_W-1:LOW_W]));

  always_ff @(posedge i_clk) begin
    low_r     <= i_a * b_low;
    high_r    <= i_a * b_high;
    product_r <= (PRODUCT_W'(high_r) <<< LOW_W) + PRODUCT_W'(low_r);
  end

  assign o_product = product_r;

endmodule
