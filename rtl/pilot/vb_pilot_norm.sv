// FFT mantissa to carrier scale: shift, round half up, saturate, two stages
module vb_pilot_norm
  import vb_pkg::*;
  import vb_pilot_pkg::*;
(
    input  logic                  i_clk,
    input  cplx18_t               i_mant,
    input  logic    [SHIFT_W-1:0] i_left,
    output cplx18_t               o_value,
    output logic                  o_sat
);

  // i_left is the block shift plus FRAC_BITS, so a right shift keeps its
  // rounding bit below the binary point.
  localparam int FRAC_BITS = -SHIFT_MIN;
  localparam int WIDE_W = MANT_W + SHIFT_MAX + FRAC_BITS;
  localparam int INT_W = WIDE_W - FRAC_BITS;
  localparam logic signed [INT_W-1:0] LIMIT = INT_W'((1 << (MANT_W - 1)) - 1);

  logic signed [WIDE_W-1:0] re_wide_r;
  logic signed [WIDE_W-1:0] im_wide_r;
  logic signed [ INT_W-1:0] re_round;
  logic signed [ INT_W-1:0] im_round;
  cplx18_t                  value_r;
  logic                     sat_r;

  // Shift
  always_ff @(posedge i_clk) begin
    re_wide_r <= WIDE_W'(i_mant.re) <<< i_left;
    im_wide_r <= WIDE_W'(i_mant.im) <<< i_left;
  end

  // Round and saturate
  assign re_round = INT_W'(re_wide_r >>> FRAC_BITS) + $signed(INT_W'(re_wide_r[FRAC_BITS-1]));
  assign im_round = INT_W'(im_wide_r >>> FRAC_BITS) + $signed(INT_W'(im_wide_r[FRAC_BITS-1]));

  always_ff @(posedge i_clk) begin
    if (re_round > LIMIT) begin
      value_r.re <= MANT_W'(LIMIT);
    end else if (re_round < -LIMIT) begin
      value_r.re <= MANT_W'(-LIMIT);
    end else begin
      value_r.re <= MANT_W'(re_round);
    end
    if (im_round > LIMIT) begin
      value_r.im <= MANT_W'(LIMIT);
    end else if (im_round < -LIMIT) begin
      value_r.im <= MANT_W'(-LIMIT);
    end else begin
      value_r.im <= MANT_W'(im_round);
    end
    sat_r <= (re_round > LIMIT) || (re_round < -LIMIT) || (im_round > LIMIT) || (im_round < -LIMIT);
  end

  assign o_value = value_r;
  assign o_sat   = sat_r;

endmodule
