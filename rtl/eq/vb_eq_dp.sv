// Per-carrier equalizer datapath, one carrier per cycle and never stalled
//
// Each branch is weighted, then z = sum conj(G) y / sum Re(conj(G) H) is formed
// through a normalized reciprocal, and the channel power over the combined
// noise goes through the log table into the reliability. After the output tap
// the carrier is sliced and the decision errors feed the MER and per-branch
// noise sums. The caller must leave room for every carrier in flight.
module vb_eq_dp
  import vb_pkg::*;
  import vb_eq_pkg::*;
#(
    parameter int NUM_BRANCHES = 1,
    localparam int OUT_LAT = DP_OUT_LAT,
    localparam int STAT_LAT = DP_STAT_LAT
) (
    input logic i_clk,
    input logic i_rst_n,

    // Per-symbol constants
    input logic           [NUM_BRANCHES-1:0][WEIGHT_W-1:0] i_weight,
    input logic signed    [       LOG_W-1:0]               i_log_noise,
    input constellation_e                                  i_constellation,

    // Carrier in
    input logic                             i_valid,
    input cplx18_t       [NUM_BRANCHES-1:0] i_h,
    input cplx18_t       [NUM_BRANCHES-1:0] i_y,
    input logic          [   CARRIER_W-1:0] i_carrier,
    input carrier_kind_e                    i_kind,
    input logic                             i_last,

    // Equalized carrier and decision
    output logic                             o_out_valid,
    output cplx_out_t                        o_out_z,
    output cplx_out_t                        o_out_decision,
    output logic          [       REL_W-1:0] o_out_rel,
    output logic          [   CARRIER_W-1:0] o_out_carrier,
    output carrier_kind_e                    o_out_kind,
    output logic                             o_out_last,
    output cplx18_t       [NUM_BRANCHES-1:0] o_out_h,
    output cplx18_t       [NUM_BRANCHES-1:0] o_out_y,

    // Decision-error powers
    output logic                                        o_stat_valid,
    output logic [     POWER_W-1:0]                     o_stat_signal,
    output logic [     POWER_W-1:0]                     o_stat_error,
    output logic [NUM_BRANCHES-1:0][BRANCH_NOISE_W-1:0] o_stat_noise
);

  localparam int PROD_W = 2 * MANT_W;
  localparam int SUM_W = PROD_W + 1;
  localparam int LZ_W = $clog2(DEN_W);
  localparam int SHIFTED_W = NUM_W + DEN_W - 1;
  localparam int NORM_SHIFT = DEN_W - MANTISSA_W;
  localparam int ROUNDED_W = SHIFTED_W - NORM_SHIFT + 1;
  localparam int Z_PROD_W = NORM_NUM_W + RECIP_W + 1;
  localparam int Z_SHIFT = 22;
  localparam int Z_ROUNDED_W = Z_PROD_W - Z_SHIFT + 1;
  localparam int REL_PROD_W = LOG_W + 1 + 12;
  localparam int LEVEL_PROD_W = MANT_W + LEVEL_W;
  localparam int BRANCH_ERR_W = LEVEL_PROD_W - 9 + 2;
  localparam int ERROR_SQ_W = 2 * ERROR_W;
  localparam int NOISE_SQ_W = 2 * MANT_W;
  localparam int H_DELAY = 15;
  localparam int Y_DELAY = 17;
  localparam logic signed [NORM_NUM_W-1:0] NORM_NUM_MAX = (1 <<< (NORM_NUM_W - 1)) - 1;
  localparam logic signed [OUT_W-1:0] OUT_MAX = (1 <<< (OUT_W - 1)) - 1;
  localparam logic signed [MANT_W-1:0] MANT_MAX = (1 <<< (MANT_W - 1)) - 1;

  typedef struct packed {
    logic [CARRIER_W-1:0] carrier;
    carrier_kind_e        kind;
    logic                 last;
  } tag_t;

  typedef struct packed {
    logic signed [SUM_W-1:0] den;
    logic signed [SUM_W-1:0] re;
    logic signed [SUM_W-1:0] im;
  } branch_sum_t;

  typedef struct packed {
    logic signed [LEVEL_W-1:0] im;
    logic signed [LEVEL_W-1:0] re;
  } level_t;

  // Valid, tag and input delay lines
  logic        [       STAT_LAT:1]                     valid_r;
  tag_t        [        OUT_LAT:1]                     tag_r;
  cplx18_t     [        H_DELAY:1][  NUM_BRANCHES-1:0] h_r;
  cplx18_t     [        Y_DELAY:1][  NUM_BRANCHES-1:0] y_r;

  // Weighting
  logic signed [MANT_W+WEIGHT_W:0]                     weighted_re_r   [NUM_BRANCHES];
  logic signed [MANT_W+WEIGHT_W:0]                     weighted_im_r   [NUM_BRANCHES];
  cplx18_t     [ NUM_BRANCHES-1:0]                     weight_h_r;

  // Products and sums
  logic signed [       PROD_W-1:0]                     den_re_r        [NUM_BRANCHES];
  logic signed [       PROD_W-1:0]                     den_im_r        [NUM_BRANCHES];
  logic signed [       PROD_W-1:0]                     num_rr_r        [NUM_BRANCHES];
  logic signed [       PROD_W-1:0]                     num_ii_r        [NUM_BRANCHES];
  logic signed [       PROD_W-1:0]                     num_ri_r        [NUM_BRANCHES];
  logic signed [       PROD_W-1:0]                     num_ir_r        [NUM_BRANCHES];
  branch_sum_t [ NUM_BRANCHES-1:0]                     branch_r;
  logic        [        DEN_W-1:0]                     den_r;
  logic signed [        NUM_W-1:0]                     num_re_r;
  logic signed [        NUM_W-1:0]                     num_im_r;
  logic signed [        NUM_W-1:0]                     num_re_sum;
  logic signed [        NUM_W-1:0]                     num_im_sum;
  logic        [        NUM_W-1:0]                     den_sum;

  // Normalization
  logic        [         LZ_W-1:0]                     leading_zeros;
  logic        [         LZ_W-1:0]                     leading_zeros_r;
  logic        [        DEN_W-1:0]                     den_s6_r;
  logic signed [        NUM_W-1:0]                     num_re_s6_r;
  logic signed [        NUM_W-1:0]                     num_im_s6_r;
  logic        [        DEN_W-1:0]                     den_norm_r;
  logic signed [    SHIFTED_W-1:0]                     num_re_shift_r;
  logic signed [    SHIFTED_W-1:0]                     num_im_shift_r;
  logic signed [   NORM_NUM_W-1:0]                     norm_re_r       [        12:8];
  logic signed [   NORM_NUM_W-1:0]                     norm_im_r       [        12:8];
  logic        [             12:6]                     zero_r;
  logic                                                zero_s13_r;
  logic        [      RECIP_W-1:0]                     recip;

  // Quotient
  logic signed [     Z_PROD_W-1:0]                     z_re_prod_r;
  logic signed [     Z_PROD_W-1:0]                     z_im_prod_r;
  cplx_out_t                                           z_r;

  // Reliability
  logic        [        LOG_W-1:0]                     log_den;
  logic signed [          LOG_W:0]                     log_ratio_r;
  logic signed [   REL_PROD_W-1:0]                     rel_prod_r;
  logic        [        REL_W-1:0]                     rel_r           [       14:10];

  // Decision and errors
  cplx_out_t                                           z_s15_r;
  level_t                                              decision_r;
  level_t                                              decision;
  logic signed [      ERROR_W-1:0]                     error_re_r;
  logic signed [      ERROR_W-1:0]                     error_im_r;
  logic        [        REL_W-1:0]                     rel_s15_r;
  logic        [   ERROR_SQ_W-1:0]                     signal_re_sq_r;
  logic        [   ERROR_SQ_W-1:0]                     signal_im_sq_r;
  logic        [   ERROR_SQ_W-1:0]                     error_re_sq_r;
  logic        [   ERROR_SQ_W-1:0]                     error_im_sq_r;
  logic        [      POWER_W-1:0]                     signal_r        [       19:17];
  logic        [      POWER_W-1:0]                     error_r         [       19:17];
  logic signed [ LEVEL_PROD_W-1:0]                     hx_rr_r         [NUM_BRANCHES];
  logic signed [ LEVEL_PROD_W-1:0]                     hx_ii_r         [NUM_BRANCHES];
  logic signed [ LEVEL_PROD_W-1:0]                     hx_ri_r         [NUM_BRANCHES];
  logic signed [ LEVEL_PROD_W-1:0]                     hx_ir_r         [NUM_BRANCHES];
  logic signed [   LEVEL_PROD_W:0]                     hx_re_r         [NUM_BRANCHES];
  logic signed [   LEVEL_PROD_W:0]                     hx_im_r         [NUM_BRANCHES];
  cplx18_t     [ NUM_BRANCHES-1:0]                     branch_err_r;
  logic        [ NUM_BRANCHES-1:0][    NOISE_SQ_W-1:0] noise_re_sq_r;
  logic        [ NUM_BRANCHES-1:0][    NOISE_SQ_W-1:0] noise_im_sq_r;
  logic        [ NUM_BRANCHES-1:0][BRANCH_NOISE_W-1:0] noise_r;

  function automatic logic signed [NORM_NUM_W-1:0] saturate_norm(
      input logic signed [ROUNDED_W-1:0] value);
    logic signed [NORM_NUM_W-1:0] result;
    result = value[NORM_NUM_W-1:0];
    if (value > ROUNDED_W'(NORM_NUM_MAX)) begin
      result = NORM_NUM_MAX;
    end else if (value < -ROUNDED_W'(NORM_NUM_MAX)) begin
      result = -NORM_NUM_MAX;
    end
    return result;
  endfunction

  function automatic logic signed [OUT_W-1:0] saturate_out(
      input logic signed [Z_ROUNDED_W-1:0] value);
    logic signed [OUT_W-1:0] result;
    result = value[OUT_W-1:0];
    if (value > Z_ROUNDED_W'(OUT_MAX)) begin
      result = OUT_MAX;
    end else if (value < -Z_ROUNDED_W'(OUT_MAX)) begin
      result = -OUT_MAX;
    end
    return result;
  endfunction

  function automatic logic signed [MANT_W-1:0] saturate_mant(
      input logic signed [BRANCH_ERR_W-1:0] value);
    logic signed [MANT_W-1:0] result;
    result = value[MANT_W-1:0];
    if (value > BRANCH_ERR_W'(MANT_MAX)) begin
      result = MANT_MAX;
    end else if (value < -BRANCH_ERR_W'(MANT_MAX)) begin
      result = -MANT_MAX;
    end
    return result;
  endfunction

  // Nearest constellation level of one component, ties to the outer level
  function automatic logic signed [LEVEL_W-1:0] slice(input logic signed [OUT_W-1:0] value,
                                                      input constellation_e constellation);
    logic [  OUT_W-1:0] magnitude;
    logic [LEVEL_W-1:0] level;
    magnitude = value[OUT_W-1] ? OUT_W'(-value) : OUT_W'(value);
    case (constellation)
      CONST_QPSK: level = LEVEL_W'(QPSK_LEVEL);
      CONST_16QAM:
      level = (magnitude >= OUT_W'(QAM16_EDGE2)) ? LEVEL_W'(QAM16_LEVEL3) : LEVEL_W'(QAM16_LEVEL1);
      default: begin
        if (magnitude >= OUT_W'(QAM64_EDGE6)) begin
          level = LEVEL_W'(QAM64_LEVEL7);
        end else if (magnitude >= OUT_W'(QAM64_EDGE4)) begin
          level = LEVEL_W'(QAM64_LEVEL5);
        end else if (magnitude >= OUT_W'(QAM64_EDGE2)) begin
          level = LEVEL_W'(QAM64_LEVEL3);
        end else begin
          level = LEVEL_W'(QAM64_LEVEL1);
        end
      end
    endcase
    return value[OUT_W-1] ? -$signed(level) : $signed(level);
  endfunction

  // Valid and delay lines
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAT_LAT-1:1], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    tag_r[1].carrier <= i_carrier;
    tag_r[1].kind <= i_kind;
    tag_r[1].last <= i_last;
    h_r[1] <= i_h;
    y_r[1] <= i_y;
    for (int stage = 2; stage <= OUT_LAT; stage++) begin
      tag_r[stage] <= tag_r[stage-1];
    end
    for (int stage = 2; stage <= H_DELAY; stage++) begin
      h_r[stage] <= h_r[stage-1];
    end
    for (int stage = 2; stage <= Y_DELAY; stage++) begin
      y_r[stage] <= y_r[stage-1];
    end
  end

  // Stages 1 and 2: branch weight G = round(a H / 2^16)
  always_ff @(posedge i_clk) begin
    for (int branch = 0; branch < NUM_BRANCHES; branch++) begin
      weighted_re_r[branch] <= $signed({1'b0, i_weight[branch]}) * i_h[branch].re;
      weighted_im_r[branch] <= $signed({1'b0, i_weight[branch]}) * i_h[branch].im;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int branch = 0; branch < NUM_BRANCHES; branch++) begin
      weight_h_r[branch].re <= MANT_W'((weighted_re_r[branch] + (1 <<< 15)) >>> 16);
      weight_h_r[branch].im <= MANT_W'((weighted_im_r[branch] + (1 <<< 15)) >>> 16);
    end
  end

  // Stage 3: products of conj(G) with H and y
  always_ff @(posedge i_clk) begin
    for (int branch = 0; branch < NUM_BRANCHES; branch++) begin
      den_re_r[branch] <= weight_h_r[branch].re * h_r[2][branch].re;
      den_im_r[branch] <= weight_h_r[branch].im * h_r[2][branch].im;
      num_rr_r[branch] <= weight_h_r[branch].re * y_r[2][branch].re;
      num_ii_r[branch] <= weight_h_r[branch].im * y_r[2][branch].im;
      num_ri_r[branch] <= weight_h_r[branch].re * y_r[2][branch].im;
      num_ir_r[branch] <= weight_h_r[branch].im * y_r[2][branch].re;
    end
  end

  // Stage 4: per-branch sums
  always_ff @(posedge i_clk) begin
    for (int branch = 0; branch < NUM_BRANCHES; branch++) begin
      branch_r[branch].den <= SUM_W'(den_re_r[branch]) + SUM_W'(den_im_r[branch]);
      branch_r[branch].re  <= SUM_W'(num_rr_r[branch]) + SUM_W'(num_ii_r[branch]);
      branch_r[branch].im  <= SUM_W'(num_ri_r[branch]) - SUM_W'(num_ir_r[branch]);
    end
  end

  // Stage 5: sums over branches
  always_comb begin
    den_sum = '0;
    num_re_sum = '0;
    num_im_sum = '0;
    for (int branch = 0; branch < NUM_BRANCHES; branch++) begin
      den_sum = den_sum + NUM_W'(branch_r[branch].den);
      num_re_sum = num_re_sum + NUM_W'(branch_r[branch].re);
      num_im_sum = num_im_sum + NUM_W'(branch_r[branch].im);
    end
  end

  always_ff @(posedge i_clk) begin
    den_r    <= DEN_W'(den_sum);
    num_re_r <= num_re_sum;
    num_im_r <= num_im_sum;
  end

  // Stage 6: leading zeros of the denominator
  always_comb begin
    leading_zeros = '0;
    for (int bit_index = 0; bit_index < DEN_W; bit_index++) begin
      if (den_r[bit_index]) begin
        leading_zeros = LZ_W'(DEN_W - 1 - bit_index);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    leading_zeros_r <= leading_zeros;
    den_s6_r        <= den_r;
    num_re_s6_r     <= num_re_r;
    num_im_s6_r     <= num_im_r;
    zero_r[6]       <= (den_r == '0);
  end

  // Stage 7: shift denominator and numerator by the same amount
  always_ff @(posedge i_clk) begin
    den_norm_r     <= den_s6_r << leading_zeros_r;
    num_re_shift_r <= SHIFTED_W'(num_re_s6_r) <<< leading_zeros_r;
    num_im_shift_r <= SHIFTED_W'(num_im_s6_r) <<< leading_zeros_r;
    zero_r[7]      <= zero_r[6];
  end

  // Stage 8: numerator on the mantissa scale, reciprocal runs alongside
  always_ff @(posedge i_clk) begin
    norm_re_r[8] <= saturate_norm(
        ROUNDED_W'((num_re_shift_r + (1 <<< (NORM_SHIFT - 1))) >>> NORM_SHIFT)
    );
    norm_im_r[8] <= saturate_norm(
        ROUNDED_W'((num_im_shift_r + (1 <<< (NORM_SHIFT - 1))) >>> NORM_SHIFT)
    );
    for (int stage = 9; stage <= 12; stage++) begin
      norm_re_r[stage] <= norm_re_r[stage-1];
      norm_im_r[stage] <= norm_im_r[stage-1];
    end
    for (int stage = 8; stage <= 12; stage++) begin
      zero_r[stage] <= zero_r[stage-1];
    end
  end

  vb_eq_recip u_recip (
      .i_clk     (i_clk),
      .i_mantissa(den_norm_r[DEN_W-1-:MANTISSA_W]),
      .o_recip   (recip)
  );

  // Stages 13 and 14: z = round(norm * recip / 2^22), saturated
  always_ff @(posedge i_clk) begin
    z_re_prod_r <= norm_re_r[12] * $signed({1'b0, recip});
    z_im_prod_r <= norm_im_r[12] * $signed({1'b0, recip});
    zero_s13_r  <= zero_r[12];
  end

  always_ff @(posedge i_clk) begin
    if (zero_s13_r) begin
      z_r <= '0;
    end else begin
      z_r.re <= saturate_out(Z_ROUNDED_W'((z_re_prod_r + (1 <<< (Z_SHIFT - 1))) >>> Z_SHIFT));
      z_r.im <= saturate_out(Z_ROUNDED_W'((z_im_prod_r + (1 <<< (Z_SHIFT - 1))) >>> Z_SHIFT));
    end
  end

  // Stages 6 to 10: reliability from log2 of the denominator
  vb_eq_log2 #(
      .IN_W(DEN_W)
  ) u_log_den (
      .i_clk  (i_clk),
      .i_value(den_r),
      .o_log  (log_den)
  );

  always_ff @(posedge i_clk) begin
    log_ratio_r <= $signed({1'b0, log_den}) - (LOG_W + 1)'(i_log_noise);
    rel_prod_r  <= REL_PROD_W'(log_ratio_r) * REL_PROD_W'(REL_GAIN);
  end

  // A zero channel gets no reliability even when the noise term is below one
  always_ff @(posedge i_clk) begin
    if (zero_r[9] || (rel_prod_r < 0)) begin
      rel_r[10] <= '0;
    end else if (((rel_prod_r + REL_PROD_W'(1 <<< 15)) >>> 16) > REL_PROD_W'(255)) begin
      rel_r[10] <= '1;
    end else begin
      rel_r[10] <= REL_W'((rel_prod_r + REL_PROD_W'(1 <<< 15)) >>> 16);
    end
    for (int stage = 11; stage <= 14; stage++) begin
      rel_r[stage] <= rel_r[stage-1];
    end
  end

  // Stage 15: decision
  assign decision.re = slice(z_r.re, i_constellation);
  assign decision.im = slice(z_r.im, i_constellation);

  always_ff @(posedge i_clk) begin
    z_s15_r    <= z_r;
    decision_r <= decision;
    error_re_r <= ERROR_W'(z_r.re) - ERROR_W'(decision.re);
    error_im_r <= ERROR_W'(z_r.im) - ERROR_W'(decision.im);
    rel_s15_r  <= rel_r[14];
  end

  // Stages 16 to 20: decision-error powers
  always_ff @(posedge i_clk) begin
    signal_re_sq_r <= decision_r.re * decision_r.re;
    signal_im_sq_r <= decision_r.im * decision_r.im;
    error_re_sq_r  <= error_re_r * error_re_r;
    error_im_sq_r  <= error_im_r * error_im_r;
    for (int branch = 0; branch < NUM_BRANCHES; branch++) begin
      hx_rr_r[branch] <= h_r[H_DELAY][branch].re * decision_r.re;
      hx_ii_r[branch] <= h_r[H_DELAY][branch].im * decision_r.im;
      hx_ri_r[branch] <= h_r[H_DELAY][branch].re * decision_r.im;
      hx_ir_r[branch] <= h_r[H_DELAY][branch].im * decision_r.re;
    end
  end

  always_ff @(posedge i_clk) begin
    signal_r[17] <= POWER_W'(signal_re_sq_r) + POWER_W'(signal_im_sq_r);
    error_r[17]  <= POWER_W'(error_re_sq_r) + POWER_W'(error_im_sq_r);
    for (int branch = 0; branch < NUM_BRANCHES; branch++) begin
      hx_re_r[branch] <= (LEVEL_PROD_W + 1)'(hx_rr_r[branch]) - (LEVEL_PROD_W + 1)'(hx_ii_r[branch]);
      hx_im_r[branch] <= (LEVEL_PROD_W + 1)'(hx_ri_r[branch]) + (LEVEL_PROD_W + 1)'(hx_ir_r[branch]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int branch = 0; branch < NUM_BRANCHES; branch++) begin
      branch_err_r[branch].re <= saturate_mant(
          BRANCH_ERR_W'(y_r[17][branch].re)
          - BRANCH_ERR_W'((hx_re_r[branch] + (LEVEL_PROD_W + 1)'(1 <<< 8)) >>> 9)
      );
      branch_err_r[branch].im <= saturate_mant(
          BRANCH_ERR_W'(y_r[17][branch].im)
          - BRANCH_ERR_W'((hx_im_r[branch] + (LEVEL_PROD_W + 1)'(1 <<< 8)) >>> 9)
      );
    end
    signal_r[18] <= signal_r[17];
    error_r[18]  <= error_r[17];
  end

  always_ff @(posedge i_clk) begin
    for (int branch = 0; branch < NUM_BRANCHES; branch++) begin
      noise_re_sq_r[branch] <= branch_err_r[branch].re * branch_err_r[branch].re;
      noise_im_sq_r[branch] <= branch_err_r[branch].im * branch_err_r[branch].im;
    end
    signal_r[19] <= signal_r[18];
    error_r[19]  <= error_r[18];
  end

  always_ff @(posedge i_clk) begin
    for (int branch = 0; branch < NUM_BRANCHES; branch++) begin
      noise_r[branch] <= BRANCH_NOISE_W'(noise_re_sq_r[branch]) + BRANCH_NOISE_W'(noise_im_sq_r[branch]);
    end
    o_stat_signal <= signal_r[19];
    o_stat_error  <= error_r[19];
  end

  assign o_out_valid       = valid_r[OUT_LAT];
  assign o_out_z           = z_s15_r;
  assign o_out_decision.re = OUT_W'(decision_r.re);
  assign o_out_decision.im = OUT_W'(decision_r.im);
  assign o_out_rel         = rel_s15_r;
  assign o_out_carrier     = tag_r[OUT_LAT].carrier;
  assign o_out_kind        = tag_r[OUT_LAT].kind;
  assign o_out_last        = tag_r[OUT_LAT].last;
  assign o_out_h           = h_r[OUT_LAT];
  assign o_out_y           = y_r[OUT_LAT];
  assign o_stat_valid      = valid_r[STAT_LAT];
  assign o_stat_noise      = noise_r;

  // Checks
`ifndef SYNTHESIS
  ap_den_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[4] |-> !den_sum[NUM_W-1])
  else $error("vb_eq_dp: negative denominator");

  ap_normalized :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[7] && !zero_r[7] |-> den_norm_r[DEN_W-1])
  else $error("vb_eq_dp: denominator not normalized");
`endif

endmodule
