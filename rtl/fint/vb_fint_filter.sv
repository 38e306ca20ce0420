// Four-tap real filter on complex values, Q2.14 coefficients
//
// Products get a stage of their own, the sums take two more, and the result
// is rounded half up (add 2^13, shift right by 14) and saturated symmetrically
// to 18 bits. Latency is four cycles with no stall.
module vb_fint_filter
  import vb_pkg::*;
#(
    parameter int SIDE_W = 1
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_valid,
    input  cplx18_t     [       3:0]             i_taps,
    input  logic signed [       3:0][COEF_W-1:0] i_coefs,
    input  logic        [SIDE_W-1:0]             i_side,
    output logic                                 o_valid,
    output cplx18_t                              o_value,
    output logic        [SIDE_W-1:0]             o_side
);

  localparam int COEF_FRAC = 14;
  localparam int PROD_W = MANT_W + COEF_W;
  localparam int SUM_W = PROD_W + 2;
  localparam int SHIFT_W = SUM_W - COEF_FRAC;
  localparam logic signed [MANT_W-1:0] MANT_MAX = (MANT_W)'((1 << (MANT_W - 1)) - 1);

  logic [3:0] valid_r;

  // Stage 1: products
  logic signed [3:0][PROD_W-1:0] re_prod_r;
  logic signed [3:0][PROD_W-1:0] im_prod_r;
  logic [SIDE_W-1:0] side_1_r;

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < 4; t++) begin
      re_prod_r[t] <= PROD_W'(i_taps[t].re) * PROD_W'($signed(i_coefs[t]));
      im_prod_r[t] <= PROD_W'(i_taps[t].im) * PROD_W'($signed(i_coefs[t]));
    end
    side_1_r <= i_side;
  end

  // Stage 2: pair sums, rounding constant folded into the upper pair
  logic signed [SUM_W-1:0] re_low_r;
  logic signed [SUM_W-1:0] re_high_r;
  logic signed [SUM_W-1:0] im_low_r;
  logic signed [SUM_W-1:0] im_high_r;
  logic [SIDE_W-1:0] side_2_r;

  always_ff @(posedge i_clk) begin
    re_low_r <= SUM_W'($signed(re_prod_r[0])) + SUM_W'($signed(re_prod_r[1]));
    re_high_r <= SUM_W'($signed(
        re_prod_r[2]
    )) + SUM_W'($signed(
        re_prod_r[3]
    )) + SUM_W'(1 << (COEF_FRAC - 1));
    im_low_r <= SUM_W'($signed(im_prod_r[0])) + SUM_W'($signed(im_prod_r[1]));
    im_high_r <= SUM_W'($signed(
        im_prod_r[2]
    )) + SUM_W'($signed(
        im_prod_r[3]
    )) + SUM_W'(1 << (COEF_FRAC - 1));
    side_2_r <= side_1_r;
  end

  // Stage 3: total
  logic signed [SUM_W-1:0] re_sum_r;
  logic signed [SUM_W-1:0] im_sum_r;
  logic [SIDE_W-1:0] side_3_r;

  always_ff @(posedge i_clk) begin
    re_sum_r <= re_low_r + re_high_r;
    im_sum_r <= im_low_r + im_high_r;
    side_3_r <= side_2_r;
  end

  // Stage 4: shift and saturate
  function automatic logic signed [MANT_W-1:0] saturate(input logic signed [SUM_W-1:0] sum);
    logic signed [SHIFT_W-1:0] shifted;
    shifted = SHIFT_W'(sum >>> COEF_FRAC);
    if (shifted > SHIFT_W'(MANT_MAX)) begin
      return MANT_MAX;
    end else if (shifted < -SHIFT_W'(MANT_MAX)) begin
      return -MANT_MAX;
    end else begin
      return MANT_W'(shifted);
    end
  endfunction

  cplx18_t value_4_r;
  logic [SIDE_W-1:0] side_4_r;

  always_ff @(posedge i_clk) begin
    value_4_r.re <= saturate(re_sum_r);
    value_4_r.im <= saturate(im_sum_r);
    side_4_r <= side_3_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[2:0], i_valid};
    end
  end

  assign o_valid = valid_r[3];
  assign o_value = value_4_r;
  assign o_side  = side_4_r;

endmodule
