// Complex multiply by a Q14 rotation, rounded and saturated to 18 bits, three stages
module vb_pilot_rot
  import vb_pkg::*;
  import vb_sine_pkg::*;
(
    input  logic                     i_clk,
    input  cplx18_t                  i_value,
    input  logic signed [TRIG_W-1:0] i_cos,
    input  logic signed [TRIG_W-1:0] i_sin,
    output cplx18_t                  o_value,
    output logic                     o_sat
);

  localparam int PRODUCT_W = MANT_W + TRIG_W;
  localparam int SUM_W = PRODUCT_W + 1;
  localparam int SHIFTED_W = SUM_W - TRIG_FRAC;
  localparam logic signed [SHIFTED_W-1:0] LIMIT = SHIFTED_W'((1 << (MANT_W - 1)) - 1);

  logic signed [PRODUCT_W-1:0] re_cos;
  logic signed [PRODUCT_W-1:0] im_sin;
  logic signed [PRODUCT_W-1:0] re_sin;
  logic signed [PRODUCT_W-1:0] im_cos;
  logic signed [    SUM_W-1:0] re_sum;
  logic signed [    SUM_W-1:0] im_sum;
  logic signed [SHIFTED_W-1:0] re_shifted;
  logic signed [SHIFTED_W-1:0] im_shifted;
  logic                        re_sat;
  logic                        im_sat;
  cplx18_t                     value_r;
  logic                        sat_r;

  // Products
  vb_pilot_mult #(
      .A_W(MANT_W),
      .B_W(TRIG_W)
  ) u_re_cos (
      .i_clk    (i_clk),
      .i_a      (i_value.re),
      .i_b      (i_cos),
      .o_product(re_cos)
  );

  vb_pilot_mult #(
      .A_W(MANT_W),
      .B_W(TRIG_W)
  ) u_im_sin (
      .i_clk    (i_clk),
      .i_a      (i_value.im),
      .i_b      (i_sin),
      .o_product(im_sin)
  );

  vb_pilot_mult #(
      .A_W(MANT_W),
      .B_W(TRIG_W)
  ) u_re_sin (
      .i_clk    (i_clk),
      .i_a      (i_value.re),
      .i_b      (i_sin),
      .o_product(re_sin)
  );

  vb_pilot_mult #(
      .A_W(MANT_W),
      .B_W(TRIG_W)
  ) u_im_cos (
      .i_clk    (i_clk),
      .i_a      (i_value.im),
      .i_b      (i_cos),
      .o_product(im_cos)
  );

  // Sum, round half up, saturate
  assign re_sum = SUM_W'(re_cos) - SUM_W'(im_sin) + SUM_W'(1 << (TRIG_FRAC - 1));
  assign im_sum = SUM_W'(re_sin) + SUM_W'(im_cos) + SUM_W'(1 << (TRIG_FRAC - 1));
  assign re_shifted = SHIFTED_W'(re_sum >>> TRIG_FRAC);
  assign im_shifted = SHIFTED_W'(im_sum >>> TRIG_FRAC);
  assign re_sat = (re_shifted > LIMIT) || (re_shifted < -LIMIT);
  assign im_sat = (im_shifted > LIMIT) || (im_shifted < -LIMIT);

  always_ff @(posedge i_clk) begin
    if (re_shifted > LIMIT) begin
      value_r.re <= MANT_W'(LIMIT);
    end else if (re_shifted < -LIMIT) begin
      value_r.re <= MANT_W'(-LIMIT);
    end else begin
      value_r.re <= MANT_W'(re_shifted);
    end
    if (im_shifted > LIMIT) begin
      value_r.im <= MANT_W'(LIMIT);
    end else if (im_shifted < -LIMIT) begin
      value_r.im <= MANT_W'(-LIMIT);
    end else begin
      value_r.im <= MANT_W'(im_shifted);
    end
    sat_r <= re_sat || im_sat;
  end

  assign o_value = value_r;
  assign o_sat   = sat_r;

endmodule
