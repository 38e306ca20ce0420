// LS value of one carrier of one branch, four cycles from the level indices
module vb_dd_calc
  import vb_pkg::*;
  import vb_dd_pkg::*;
(
    input  logic                      i_clk,
    input  logic signed [INDEX_W-1:0] i_index_re,
    input  logic signed [INDEX_W-1:0] i_index_im,
    input  recip_t                    i_recip,
    input  logic                      i_negate,
    input  select_e                   i_select,
    input  cplx18_t                   i_y,
    input  cplx18_t                   i_h,
    output cplx18_t                   o_value
);

  localparam int HIGH_W = RECIP_W - RECIP_W / 2;
  localparam int LOW_W = RECIP_W / 2;
  localparam logic signed [MANT_W-1:0] SAT_MAX = MANT_W'((1 << (MANT_W - 1)) - 1);

  // Stage 2
  logic signed [     PRODUCT_W-1:0] product_re_r;
  logic signed [     PRODUCT_W-1:0] product_im_r;
  logic signed [       PILOT_W-1:0] pilot_re_r;
  logic signed [       PILOT_W-1:0] pilot_im_r;
  recip_t                           recip_2_r;
  select_e                          select_2_r;
  cplx18_t                          h_2_r;

  // Stage 3
  logic signed [PRODUCT_W+HIGH_W:0] high_re_r;
  logic signed [PRODUCT_W+HIGH_W:0] high_im_r;
  logic signed [ PRODUCT_W+LOW_W:0] low_re_r;
  logic signed [ PRODUCT_W+LOW_W:0] low_im_r;
  cplx18_t                          pilot_3_r;
  logic        [       SHIFT_W-1:0] shift_3_r;
  select_e                          select_3_r;
  cplx18_t                          h_3_r;

  // Stage 4
  logic signed [        WIDE_W-1:0] wide_re_r;
  logic signed [        WIDE_W-1:0] wide_im_r;
  cplx18_t                          pilot_4_r;
  logic        [       SHIFT_W-1:0] shift_4_r;
  select_e                          select_4_r;
  cplx18_t                          h_4_r;

  // Stage 5
  cplx18_t                          value_r;

  logic signed [     PRODUCT_W-1:0] y_re;
  logic signed [     PRODUCT_W-1:0] y_im;
  logic signed [     PRODUCT_W-1:0] index_re;
  logic signed [     PRODUCT_W-1:0] index_im;
  logic signed [       PILOT_W-1:0] pilot_round_re;
  logic signed [       PILOT_W-1:0] pilot_round_im;
  logic signed [       PILOT_W-1:0] triple_re;
  logic signed [       PILOT_W-1:0] triple_im;
  logic signed [        WIDE_W-1:0] rounded_re;
  logic signed [        WIDE_W-1:0] rounded_im;
  cplx18_t                          ls;

  function automatic logic signed [MANT_W-1:0] sat18(input logic signed [WIDE_W-1:0] value);
    if (value > WIDE_W'(SAT_MAX)) begin
      return SAT_MAX;
    end else if (value < -WIDE_W'(SAT_MAX)) begin
      return -SAT_MAX;
    end
    return value[MANT_W-1:0];
  endfunction

  function automatic logic signed [WIDE_W-1:0] half_lsb(input logic [SHIFT_W-1:0] shift);
    return $signed(WIDE_W'(1) << (SHIFT_BASE - 1 + int'(shift)));
  endfunction

  function automatic logic signed [WIDE_W-1:0] shift_down(input logic signed [WIDE_W-1:0] value,
                                                          input logic [SHIFT_W-1:0] shift);
    return value >>> (SHIFT_BASE + int'(shift));
  endfunction

  // Conjugate products and pilot triples
  assign y_re = PRODUCT_W'(i_y.re);
  assign y_im = PRODUCT_W'(i_y.im);
  assign index_re = PRODUCT_W'(i_index_re);
  assign index_im = PRODUCT_W'(i_index_im);
  assign triple_re = PILOT_W'(i_y.re) + (PILOT_W'(i_y.re) <<< 1);
  assign triple_im = PILOT_W'(i_y.im) + (PILOT_W'(i_y.im) <<< 1);

  always_ff @(posedge i_clk) begin
    product_re_r <= index_re * y_re + index_im * y_im;
    product_im_r <= index_re * y_im - index_im * y_re;
    pilot_re_r   <= i_negate ? -triple_re : triple_re;
    pilot_im_r   <= i_negate ? -triple_im : triple_im;
    recip_2_r    <= i_recip;
    select_2_r   <= i_select;
    h_2_r        <= i_h;
  end

  // Partial products and pilot rounding
  assign pilot_round_re = (pilot_re_r + PILOT_W'(2)) >>> 2;
  assign pilot_round_im = (pilot_im_r + PILOT_W'(2)) >>> 2;

  always_ff @(posedge i_clk) begin
    high_re_r    <= product_re_r * $signed({1'b0, recip_2_r.mant[RECIP_W-1:LOW_W]});
    high_im_r    <= product_im_r * $signed({1'b0, recip_2_r.mant[RECIP_W-1:LOW_W]});
    low_re_r     <= product_re_r * $signed({1'b0, recip_2_r.mant[LOW_W-1:0]});
    low_im_r     <= product_im_r * $signed({1'b0, recip_2_r.mant[LOW_W-1:0]});
    pilot_3_r.re <= sat18(WIDE_W'(pilot_round_re));
    pilot_3_r.im <= sat18(WIDE_W'(pilot_round_im));
    shift_3_r    <= recip_2_r.shift;
    select_3_r   <= select_2_r;
    h_3_r        <= h_2_r;
  end

  // Product sum with the rounding half, so that stage 5 only shifts and saturates
  always_ff @(posedge i_clk) begin
    wide_re_r  <= (WIDE_W'(high_re_r) <<< LOW_W) + WIDE_W'(low_re_r) + half_lsb(shift_3_r);
    wide_im_r  <= (WIDE_W'(high_im_r) <<< LOW_W) + WIDE_W'(low_im_r) + half_lsb(shift_3_r);
    pilot_4_r  <= pilot_3_r;
    shift_4_r  <= shift_3_r;
    select_4_r <= select_3_r;
    h_4_r      <= h_3_r;
  end

  // Shift, saturation and selection
  assign rounded_re = shift_down(wide_re_r, shift_4_r);
  assign rounded_im = shift_down(wide_im_r, shift_4_r);
  assign ls.re = sat18(rounded_re);
  assign ls.im = sat18(rounded_im);

  always_ff @(posedge i_clk) begin
    case (select_4_r)
      SELECT_PILOT: value_r <= pilot_4_r;
      SELECT_LS:    value_r <= ls;
      default:      value_r <= h_4_r;
    endcase
  end

  assign o_value = value_r;

endmodule
