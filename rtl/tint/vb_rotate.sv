// Pipelined rotation of a carrier value by exp(+j 2 pi phase / 8192)
//
// The angle is folded into one octant and looked up in the two octant tables
// of the Q1.14 quarter wave, the four products get a stage of their own, and
// the sums are rounded half up and saturated symmetrically to 18 bits. The
// pipeline never stalls, so clients reserve room for its five stages up front.
module vb_rotate
  import vb_pkg::*;
  import vb_tint_pkg::ROTATE_LATENCY;
  import vb_sine_pkg::TRIG_W;
  import vb_sine_pkg::TRIG_FRAC;
  import vb_sine_pkg::QUARTER_W;
  import vb_sine_pkg::OCTANT_INDEX_W;
  import vb_sine_pkg::octant_sine;
  import vb_sine_pkg::octant_cosine;
#(
    parameter int SIDE_W = 1
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_valid,
    input  logic    [FFT_LOG2_MAX-1:0] i_phase,
    input  cplx18_t                    i_value,
    input  logic    [      SIDE_W-1:0] i_side,
    output logic                       o_valid,
    output cplx18_t                    o_value,
    output logic    [      SIDE_W-1:0] o_side
);

  localparam int PROD_W = MANT_W + TRIG_W;
  localparam int SUM_W = PROD_W + 1;
  localparam logic [11:0] QUARTER = 12'd2048;
  localparam logic [11:0] OCTANT = 12'd1024;
  localparam logic signed [MANT_W-1:0] MANT_MAX = (MANT_W)'((1 << (MANT_W - 1)) - 1);

  logic [ROTATE_LATENCY-1:0] valid_r;

  // Stage 0: fold the angle
  logic [11:0] quarter_angle;
  logic [OCTANT_INDEX_W-1:0] octant_index_r;
  logic octant_swap_r;
  logic [1:0] quadrant_r;
  cplx18_t value_0_r;
  logic [SIDE_W-1:0] side_0_r;

  assign quarter_angle = {1'b0, i_phase[10:0]};

  always_ff @(posedge i_clk) begin
    octant_swap_r <= quarter_angle > OCTANT;
    octant_index_r <= OCTANT_INDEX_W'((quarter_angle > OCTANT) ? QUARTER - quarter_angle : quarter_angle);
    quadrant_r <= i_phase[12:11];
    value_0_r <= i_value;
    side_0_r <= i_side;
  end

  // Stage 1: table and quadrant signs
  logic [QUARTER_W-1:0] octant_low;
  logic [QUARTER_W-1:0] octant_high;
  logic [QUARTER_W-1:0] table_sin;
  logic [QUARTER_W-1:0] table_cos;
  logic signed [TRIG_W-1:0] sin_positive;
  logic signed [TRIG_W-1:0] cos_positive;
  logic signed [TRIG_W-1:0] sin_nxt;
  logic signed [TRIG_W-1:0] cos_nxt;
  logic signed [TRIG_W-1:0] sin_r;
  logic signed [TRIG_W-1:0] cos_r;
  cplx18_t value_1_r;
  logic [SIDE_W-1:0] side_1_r;

  assign octant_low = octant_sine(octant_index_r);
  assign octant_high = octant_cosine(octant_index_r);
  assign table_sin = octant_swap_r ? octant_high : octant_low;
  assign table_cos = octant_swap_r ? octant_low : octant_high;

  assign sin_positive = $signed({1'b0, table_sin});
  assign cos_positive = $signed({1'b0, table_cos});

  always_comb begin
    unique case (quadrant_r)
      2'd0: begin
        sin_nxt = sin_positive;
        cos_nxt = cos_positive;
      end
      2'd1: begin
        sin_nxt = cos_positive;
        cos_nxt = -sin_positive;
      end
      2'd2: begin
        sin_nxt = -sin_positive;
        cos_nxt = -cos_positive;
      end
      2'd3: begin
        sin_nxt = -cos_positive;
        cos_nxt = sin_positive;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    sin_r <= sin_nxt;
    cos_r <= cos_nxt;
    value_1_r <= value_0_r;
    side_1_r <= side_0_r;
  end

  // Stage 2: products
  logic signed [PROD_W-1:0] re_cos_r;
  logic signed [PROD_W-1:0] im_sin_r;
  logic signed [PROD_W-1:0] re_sin_r;
  logic signed [PROD_W-1:0] im_cos_r;
  logic [SIDE_W-1:0] side_2_r;

  always_ff @(posedge i_clk) begin
    re_cos_r <= PROD_W'(value_1_r.re) * PROD_W'(cos_r);
    im_sin_r <= PROD_W'(value_1_r.im) * PROD_W'(sin_r);
    re_sin_r <= PROD_W'(value_1_r.re) * PROD_W'(sin_r);
    im_cos_r <= PROD_W'(value_1_r.im) * PROD_W'(cos_r);
    side_2_r <= side_1_r;
  end

  // Stage 3: sums with the rounding half
  logic signed [SUM_W-1:0] re_sum_r;
  logic signed [SUM_W-1:0] im_sum_r;
  logic [SIDE_W-1:0] side_3_r;

  always_ff @(posedge i_clk) begin
    re_sum_r <= SUM_W'(re_cos_r) - SUM_W'(im_sin_r) + SUM_W'(1 << (TRIG_FRAC - 1));
    im_sum_r <= SUM_W'(re_sin_r) + SUM_W'(im_cos_r) + SUM_W'(1 << (TRIG_FRAC - 1));
    side_3_r <= side_2_r;
  end

  // Stage 4: shift and saturate
  logic signed [SUM_W-TRIG_FRAC-1:0] re_shift;
  logic signed [SUM_W-TRIG_FRAC-1:0] im_shift;
  cplx18_t value_4_r;
  logic [SIDE_W-1:0] side_4_r;

  assign re_shift = (SUM_W - TRIG_FRAC)'(re_sum_r >>> TRIG_FRAC);
  assign im_shift = (SUM_W - TRIG_FRAC)'(im_sum_r >>> TRIG_FRAC);

  function automatic logic signed [MANT_W-1:0] saturate(input logic signed [SUM_W-TRIG_FRAC-1:0] x);
    if (x > (SUM_W - TRIG_FRAC)'(MANT_MAX)) begin
      return MANT_MAX;
    end else if (x < -(SUM_W - TRIG_FRAC)'(MANT_MAX)) begin
      return -MANT_MAX;
    end else begin
      return MANT_W'(x);
    end
  endfunction

  always_ff @(posedge i_clk) begin
    value_4_r.re <= saturate(re_shift);
    value_4_r.im <= saturate(im_shift);
    side_4_r <= side_3_r;
  end

  // Valid pipe
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[ROTATE_LATENCY-2:0], i_valid};
    end
  end

  assign o_valid = valid_r[ROTATE_LATENCY-1];
  assign o_value = value_4_r;
  assign o_side  = side_4_r;

endmodule
