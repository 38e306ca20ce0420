// Radix-2^2 butterfly with input scaling and twiddle multiply
//
// The four inputs are shifted by the pass's block-floating-point step, then
// combined as two radix-2 stages with the trivial -j between them, and the
// three non-trivial outputs are multiplied by their twiddles. A radix-2 pass
// skips the first stage and forms two butterflies on lane pairs (0, 1) and
// (2, 3). The inverse transform swaps real and imaginary parts at the first
// input and the last output.
module vb_fft_bfly
  import vb_pkg::*;
  import vb_fft_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                      i_valid,
    input logic                      i_from_sample,
    input cplx12_t     [        3:0] i_sample,
    input cplx18_t     [        3:0] i_data,
    input logic                      i_swap_in,
    input logic                      i_swap_out,
    input logic                      i_radix2,
    input logic signed [SHIFT_W-1:0] i_shift,
    input cplx18_t     [        2:0] i_twiddle,

    output logic          o_valid,
    output cplx18_t [3:0] o_data
);

  localparam int STAGES = BFLY_LATENCY;
  localparam int SPLIT = 9;
  localparam int HIGH_PROD_W = 2 * MANT_W - SPLIT;
  localparam int LOW_PROD_W = MANT_W + SPLIT + 1;
  localparam int PROD_W = 2 * MANT_W;
  localparam int SUM_W = PROD_W + 1;
  localparam int TWIDDLE_FRAC = 16;
  localparam logic signed [SUM_W-1:0] ROUND_HALF = SUM_W'(1) <<< (TWIDDLE_FRAC - 1);

  typedef logic signed [MANT_W-1:0] mant_t;

  function automatic mant_t scale(mant_t value, logic signed [SHIFT_W-1:0] shift);
    logic signed [MANT_W:0] biased;
    if (shift <= 0) begin
      return value <<< (-shift);
    end
    biased = (MANT_W + 1)'(value) + ((MANT_W + 1)'(1) <<< (shift - 1));
    return mant_t'(biased >>> shift);
  endfunction

  // Valid
  logic [STAGES-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  // Source, swap and shift
  cplx18_t [3:0] scaled_r;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < 4; lane++) begin
      mant_t re;
      mant_t im;
      if (i_from_sample) begin
        re = mant_t'(i_sample[lane].re);
        im = mant_t'(i_sample[lane].im);
      end else begin
        re = i_data[lane].re;
        im = i_data[lane].im;
      end
      if (i_swap_in) begin
        scaled_r[lane].re <= scale(im, i_shift);
        scaled_r[lane].im <= scale(re, i_shift);
      end else begin
        scaled_r[lane].re <= scale(re, i_shift);
        scaled_r[lane].im <= scale(im, i_shift);
      end
    end
  end

  // First radix-2 stage
  cplx18_t [3:0] first_r;

  always_ff @(posedge i_clk) begin
    if (i_radix2) begin
      first_r <= scaled_r;
    end else begin
      first_r[0].re <= scaled_r[0].re + scaled_r[2].re;
      first_r[0].im <= scaled_r[0].im + scaled_r[2].im;
      first_r[1].re <= scaled_r[1].re + scaled_r[3].re;
      first_r[1].im <= scaled_r[1].im + scaled_r[3].im;
      first_r[2].re <= scaled_r[0].re - scaled_r[2].re;
      first_r[2].im <= scaled_r[0].im - scaled_r[2].im;
      first_r[3].re <= scaled_r[1].im - scaled_r[3].im;
      first_r[3].im <= scaled_r[3].re - scaled_r[1].re;
    end
  end

  // Second radix-2 stage, outputs in point order
  cplx18_t [3:0] second_r;
  cplx18_t [1:0] sum_even;
  cplx18_t [1:0] sum_odd;

  always_comb begin
    sum_even[0].re = first_r[0].re + first_r[1].re;
    sum_even[0].im = first_r[0].im + first_r[1].im;
    sum_even[1].re = first_r[0].re - first_r[1].re;
    sum_even[1].im = first_r[0].im - first_r[1].im;
    sum_odd[0].re  = first_r[2].re + first_r[3].re;
    sum_odd[0].im  = first_r[2].im + first_r[3].im;
    sum_odd[1].re  = first_r[2].re - first_r[3].re;
    sum_odd[1].im  = first_r[2].im - first_r[3].im;
  end

  always_ff @(posedge i_clk) begin
    second_r[0] <= sum_even[0];
    if (i_radix2) begin
      second_r[1] <= sum_even[1];
      second_r[2] <= sum_odd[0];
    end else begin
      second_r[1] <= sum_odd[0];
      second_r[2] <= sum_even[1];
    end
    second_r[3] <= sum_odd[1];
  end

  // Twiddle products. Each 18x18 product is formed as two 18x9 partial
  // products in one stage and added in the next, because a full 18x18
  // multiplier does not fit the 533 MHz period at the slow corner.
  typedef logic signed [HIGH_PROD_W-1:0] high_prod_t;
  typedef logic signed [LOW_PROD_W-1:0] low_prod_t;
  typedef logic signed [PROD_W-1:0] prod_t;

  function automatic high_prod_t high_product(mant_t value, logic signed [MANT_W-SPLIT-1:0] part);
    return value * part;
  endfunction

  function automatic low_prod_t low_product(mant_t value, logic [SPLIT-1:0] part);
    return value * $signed({1'b0, part});
  endfunction

  function automatic prod_t join_product(high_prod_t high, low_prod_t low);
    return (prod_t'(high) <<< SPLIT) + prod_t'(low);
  endfunction

  high_prod_t rr_high_r[3];
  high_prod_t ii_high_r[3];
  high_prod_t ri_high_r[3];
  high_prod_t ir_high_r[3];
  low_prod_t rr_low_r[3];
  low_prod_t ii_low_r[3];
  low_prod_t ri_low_r[3];
  low_prod_t ir_low_r[3];
  prod_t prod_rr_r[3];
  prod_t prod_ii_r[3];
  prod_t prod_ri_r[3];
  prod_t prod_ir_r[3];
  cplx18_t lane0_d1_r;
  cplx18_t lane0_r;

  always_ff @(posedge i_clk) begin
    lane0_d1_r <= second_r[0];
    for (int k = 0; k < 3; k++) begin
      rr_high_r[k] <= high_product(second_r[k+1].re, i_twiddle[k].re[MANT_W-1:SPLIT]);
      ii_high_r[k] <= high_product(second_r[k+1].im, i_twiddle[k].im[MANT_W-1:SPLIT]);
      ri_high_r[k] <= high_product(second_r[k+1].re, i_twiddle[k].im[MANT_W-1:SPLIT]);
      ir_high_r[k] <= high_product(second_r[k+1].im, i_twiddle[k].re[MANT_W-1:SPLIT]);
      rr_low_r[k]  <= low_product(second_r[k+1].re, i_twiddle[k].re[SPLIT-1:0]);
      ii_low_r[k]  <= low_product(second_r[k+1].im, i_twiddle[k].im[SPLIT-1:0]);
      ri_low_r[k]  <= low_product(second_r[k+1].re, i_twiddle[k].im[SPLIT-1:0]);
      ir_low_r[k]  <= low_product(second_r[k+1].im, i_twiddle[k].re[SPLIT-1:0]);
    end
  end

  always_ff @(posedge i_clk) begin
    lane0_r <= lane0_d1_r;
    for (int k = 0; k < 3; k++) begin
      prod_rr_r[k] <= join_product(rr_high_r[k], rr_low_r[k]);
      prod_ii_r[k] <= join_product(ii_high_r[k], ii_low_r[k]);
      prod_ri_r[k] <= join_product(ri_high_r[k], ri_low_r[k]);
      prod_ir_r[k] <= join_product(ir_high_r[k], ir_low_r[k]);
    end
  end

  // Sums, rounding and output swap
  cplx18_t [3:0] product;
  cplx18_t [3:0] out_r;

  always_comb begin
    logic signed [SUM_W-1:0] sum_re;
    logic signed [SUM_W-1:0] sum_im;
    product[0] = lane0_r;
    for (int k = 0; k < 3; k++) begin
      sum_re = SUM_W'(prod_rr_r[k]) - SUM_W'(prod_ii_r[k]) + ROUND_HALF;
      sum_im = SUM_W'(prod_ri_r[k]) + SUM_W'(prod_ir_r[k]) + ROUND_HALF;
      product[k+1].re = mant_t'(sum_re >>> TWIDDLE_FRAC);
      product[k+1].im = mant_t'(sum_im >>> TWIDDLE_FRAC);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < 4; lane++) begin
      if (i_swap_out) begin
        out_r[lane].re <= product[lane].im;
        out_r[lane].im <= product[lane].re;
      end else begin
        out_r[lane] <= product[lane];
      end
    end
  end

  assign o_valid = valid_r[STAGES-1];
  assign o_data  = out_r;

  // Checks
`ifndef SYNTHESIS
  function automatic logic in_headroom(mant_t value, logic radix2);
    int limit;
    limit = radix2 ? (1 << 15) : (1 << 14);
    return (int'(value) <= limit) && (int'(value) >= -limit);
  endfunction

  logic [3:0] scaled_within;

  always_comb begin
    for (int lane = 0; lane < 4; lane++) begin
      scaled_within[lane] = in_headroom(scaled_r[lane].re, i_radix2) &&
          in_headroom(scaled_r[lane].im, i_radix2);
    end
  end

  ap_headroom :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[0] |-> &scaled_within)
  else $error("vb_fft_bfly: scaled input beyond the butterfly headroom");
`endif

endmodule
