// Measurement datapath of the pilot unit
//
// Every carrier near a continual pilot or on a TPS carrier is compared with
// the same carrier of the previous measured symbol, which is read from one
// bank of the previous-symbol store while this symbol is written to the other.
// The previous value is first rotated by the window-move ramp, then the
// products feed the phase-energy, common-phase, band-half, TPS and
// integer-offset accumulators, and the continual-pilot energy is summed for
// the lock ratio. Every grid carrier is also correlated with the grid carrier
// 12 below it, both taken with their reference signs, per pilot class. i_finish
// starts a short sequence that turns the accumulators into the job's results
// and ends with o_results_ready.
module vb_pilot_meas
  import vb_pkg::*;
  import vb_pilot_pkg::*;
  import vb_sine_pkg::TRIG_W;
(
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic                                         i_clear,
    input  logic                                         i_active,
    input  logic                                         i_bank,
    input  logic                                         i_cp_enter,
    input  logic                                         i_read,
    input  logic         [PREV_ADDR_W-1:0]               i_read_rank,
    input  logic signed  [     TRIG_W-1:0]               i_ramp_cos,
    input  logic signed  [     TRIG_W-1:0]               i_ramp_sin,
    input  logic                                         i_valid_6,
    input  carrier_tag_t                                 i_tag_6,
    input  cplx18_t                                      i_value_6,
    input  logic                                         i_finish,
    output logic                                         o_results_ready,
    input  logic         [            1:0]               i_expected_phase,
    output logic                                         o_last_done,
    output logic         [            3:0][ENERGY_W-1:0] o_phase_energy,
    output coherent_t    [            3:0]               o_coherent,
    output logic         [            1:0]               o_phase_best,
    output logic                                         o_phase_mismatch,
    output corr_t                                        o_cpe_corr,
    output corr_t                                        o_slope_corr,
    output logic signed  [     CORR_W-1:0]               o_tps_metric,
    output logic         [CFO_OFFSETS-1:0][METRIC_W-1:0] o_cfo_metric,
    output logic         [   METRIC_W-1:0]               o_quality,
    output logic         [   METRIC_W-1:0]               o_power,
    output logic         [ CP_COUNT_W-1:0]               o_votes,
    output logic         [ CP_COUNT_W-1:0]               o_pilots
);

  localparam int PRODUCT_W = 2 * MANT_W;
  localparam int SUM_W = PRODUCT_W + 1;
  localparam int SLOPE_PRODUCT_W = 2 * SLOPE_IN_W;
  localparam int SLOPE_SHIFT_W = $clog2(CORR_W);
  localparam int FINISH_STEPS = 4;
  localparam int PAIR_SPACING = SP_SPACING;
  localparam int GRID_LAG = SP_SPACING / 3;

  // The accumulators see a carrier ACC_STAGE cycles after the walker issued it
  localparam int ACC_STAGE = 10;
  localparam int WINDOW_LOW = ACC_STAGE - CFO_RANGE_MAX - 1;
  localparam int CP_LINE_W = WINDOW_LOW + CFO_OFFSETS;

  // Previous-symbol store
  /* verilator lint_off UNUSEDSIGNAL */
  // Port 0 only writes
  logic         [                1:0][CPLX18_W-1:0] bank_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                             read_en;
  logic                                             write_en;
  cplx18_t                                          previous;
  cplx18_t                                          previous_rotated;
  /* verilator lint_off UNUSEDSIGNAL */
  // Saturations of the measurement pass are not counted
  logic                                             rotate_sat;
  /* verilator lint_on UNUSEDSIGNAL */

  // Products and sums
  cplx18_t                                          value_7_r;
  logic                                             valid_7_r;
  logic                                             valid_8_r;
  logic                                             valid_9_r;
  logic                                             acc_valid_r;
  logic                                             done_valid_r;
  // The tag is delayed whole and synthesis drops the fields read only by extraction
  /* verilator lint_off UNUSEDSIGNAL */
  carrier_tag_t                                     tag_7_r;
  carrier_tag_t                                     tag_8_r;
  carrier_tag_t                                     tag_9_r;
  carrier_tag_t                                     acc_tag_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                             done_last_r;
  logic signed  [      PRODUCT_W-1:0]               yr_pr;
  logic signed  [      PRODUCT_W-1:0]               yi_pi;
  logic signed  [      PRODUCT_W-1:0]               yi_pr;
  logic signed  [      PRODUCT_W-1:0]               yr_pi;
  logic signed  [      PRODUCT_W-1:0]               yr_yr;
  logic signed  [      PRODUCT_W-1:0]               yi_yi;
  logic signed  [          SUM_W-1:0]               z_re_sum;
  logic signed  [          SUM_W-1:0]               z_im_sum;
  logic signed  [          SUM_W-1:0]               energy_sum;
  logic signed  [            Z_W-1:0]               z_re_r;
  logic signed  [            Z_W-1:0]               z_im_r;
  logic         [            Z_W-1:0]               energy_r;

  // Coherent pilot correlation
  cplx18_t      [       GRID_LAG-1:0]               grid_value_r;
  logic         [       GRID_LAG-1:0]               grid_sign_r;
  logic                                             pair_7;
  logic                                             pair_8_r;
  logic                                             pair_9_r;
  logic                                             pair_10_r;
  logic                                             flip_8_r;
  logic                                             flip_9_r;
  logic                                             flip_10_r;
  logic signed  [      PRODUCT_W-1:0]               cr_pr;
  logic signed  [      PRODUCT_W-1:0]               ci_pi;
  logic signed  [      PRODUCT_W-1:0]               ci_pr;
  logic signed  [      PRODUCT_W-1:0]               cr_pi;
  logic signed  [          SUM_W-1:0]               pair_re_sum;
  logic signed  [          SUM_W-1:0]               pair_im_sum;
  logic signed  [            Z_W-1:0]               pair_re_r;
  logic signed  [            Z_W-1:0]               pair_im_r;
  coherent_t    [                3:0]               coherent_acc_r;

  // Per-pilot vote
  logic signed  [      PRODUCT_W-1:0]               pr_pr;
  logic signed  [      PRODUCT_W-1:0]               pi_pi;
  logic signed  [          SUM_W-1:0]               energy_previous_sum;
  logic         [            Z_W-1:0]               energy_previous_r;
  logic signed  [              Z_W:0]               vote_value;
  logic                                             vote_pass;
  logic                                             vote_pass_r;
  logic                                             vote_valid_r;
  logic         [         CORR_W-1:0]               phase_re_r;
  logic         [         CORR_W-1:0]               phase_im_r;
  logic         [                1:0]               quadrant_r;
  logic         [     CP_COUNT_W-1:0]               vote_acc_r;
  logic         [     CP_COUNT_W-1:0]               pilot_acc_r;
  logic         [     CP_COUNT_W-1:0]               votes_r;
  logic         [     CP_COUNT_W-1:0]               pilots_r;

  // Accumulators
  logic         [      CP_LINE_W-1:0]               cp_line_r;
  logic         [    CFO_OFFSETS-1:0]               cp_window;
  logic         [                3:0][ENERGY_W-1:0] energy_acc_r;
  corr_t                                            cpe_acc_r;
  corr_t                                            upper_acc_r;
  corr_t                                            lower_acc_r;
  logic signed  [         CORR_W-1:0]               tps_acc_r;
  corr_t        [    CFO_OFFSETS-1:0]               cfo_acc_r;
  logic         [    CFO_OFFSETS-1:0][METRIC_W-1:0] cfo_metric_r;
  logic         [       METRIC_W-1:0]               quality_r;
  logic         [       METRIC_W-1:0]               cpe_magnitude_r;
  logic         [       METRIC_W-1:0]               power_acc_r;
  logic         [       METRIC_W-1:0]               power_previous_r;
  logic         [       METRIC_W-1:0]               power_r;
  logic         [         CORR_W-1:0]               half_bits;
  logic         [         CORR_W-1:0]               half_bits_r;
  logic         [  SLOPE_SHIFT_W-1:0]               half_shift;
  logic signed  [     SLOPE_IN_W-1:0]               upper_re_r;
  logic signed  [     SLOPE_IN_W-1:0]               upper_im_r;
  logic signed  [     SLOPE_IN_W-1:0]               lower_re_r;
  logic signed  [     SLOPE_IN_W-1:0]               lower_im_r;
  logic signed  [SLOPE_PRODUCT_W-1:0]               ur_lr_r;
  logic signed  [SLOPE_PRODUCT_W-1:0]               ui_li_r;
  logic signed  [SLOPE_PRODUCT_W-1:0]               ui_lr_r;
  logic signed  [SLOPE_PRODUCT_W-1:0]               ur_li_r;
  logic signed  [  SLOPE_PRODUCT_W:0]               slope_re_sum;
  logic signed  [  SLOPE_PRODUCT_W:0]               slope_im_sum;
  corr_t                                            slope_r;
  logic         [   FINISH_STEPS-1:0]               finish_r;
  logic         [                1:0]               best_r;
  logic                                             mismatch_r;
  logic         [                1:0]               best;

  // Store access, one bank read and the other written in a pass. Both banks
  // share one pool of three macros. The read at stage 3 and the write at stage
  // 6 are at most three ranks apart and the banks start PREV_SPACING words
  // apart, so the two never meet in one macro. Both enables are held low in
  // reset, because the stage valids hold power-up values until the first edge.
  assign read_en  = i_rst_n && i_active && i_read;
  assign write_en = i_rst_n && i_active && i_valid_6 && i_tag_6.in_store;

  vb_ram_pool #(
      .PORTS  (2),
      .REGIONS(2),
      .DEPTH  (PREV_DEPTH),
      .SPACING(PREV_SPACING),
      .WIDTH  (CPLX18_W)
  ) u_store (
      .i_clk   (i_clk),
      .i_en    ({read_en, write_en}),
      .i_we    (2'b01),
      .i_region({!i_bank, i_bank}),
      .i_addr  ({i_read_rank, i_tag_6.rank}),
      .i_wdata ({CPLX18_W'(0), i_value_6}),
      .o_rdata (bank_rdata),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_bank  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign previous = bank_rdata[1];

  // Window-move ramp onto the previous value
  vb_pilot_rot u_ramp (
      .i_clk  (i_clk),
      .i_value(previous),
      .i_cos  (i_ramp_cos),
      .i_sin  (i_ramp_sin),
      .o_value(previous_rotated),
      .o_sat  (rotate_sat)
  );

  // The current value waits one cycle for the rotated previous value
  always_ff @(posedge i_clk) begin
    value_7_r <= i_value_6;
    tag_7_r   <= i_tag_6;
    tag_8_r   <= tag_7_r;
    tag_9_r   <= tag_8_r;
  end

  // Products, two stages each
  vb_pilot_mult u_yr_pr (
      .i_clk    (i_clk),
      .i_a      (value_7_r.re),
      .i_b      (previous_rotated.re),
      .o_product(yr_pr)
  );

  vb_pilot_mult u_yi_pi (
      .i_clk    (i_clk),
      .i_a      (value_7_r.im),
      .i_b      (previous_rotated.im),
      .o_product(yi_pi)
  );

  vb_pilot_mult u_yi_pr (
      .i_clk    (i_clk),
      .i_a      (value_7_r.im),
      .i_b      (previous_rotated.re),
      .o_product(yi_pr)
  );

  vb_pilot_mult u_yr_pi (
      .i_clk    (i_clk),
      .i_a      (value_7_r.re),
      .i_b      (previous_rotated.im),
      .o_product(yr_pi)
  );

  vb_pilot_mult u_yr_yr (
      .i_clk    (i_clk),
      .i_a      (value_7_r.re),
      .i_b      (value_7_r.re),
      .o_product(yr_yr)
  );

  vb_pilot_mult u_yi_yi (
      .i_clk    (i_clk),
      .i_a      (value_7_r.im),
      .i_b      (value_7_r.im),
      .o_product(yi_yi)
  );

  // Correlation and energy, rounded
  assign z_re_sum   = SUM_W'(yr_pr) + SUM_W'(yi_pi) + SUM_W'(1 << (Z_SHIFT - 1));
  assign z_im_sum   = SUM_W'(yi_pr) - SUM_W'(yr_pi) + SUM_W'(1 << (Z_SHIFT - 1));
  assign energy_sum = SUM_W'(yr_yr) + SUM_W'(yi_yi) + SUM_W'(1 << (Z_SHIFT - 1));

  always_ff @(posedge i_clk) begin
    z_re_r    <= Z_W'(z_re_sum >>> Z_SHIFT);
    z_im_r    <= Z_W'(z_im_sum >>> Z_SHIFT);
    energy_r  <= $unsigned(Z_W'(energy_sum >>> Z_SHIFT));
    acc_tag_r <= tag_9_r;
  end

  // Grid carriers of the last 12 carriers, newest first
  always_ff @(posedge i_clk) begin
    if (valid_7_r && tag_7_r.on_grid) begin
      grid_value_r <= {grid_value_r[GRID_LAG-2:0], value_7_r};
      grid_sign_r  <= {grid_sign_r[GRID_LAG-2:0], tag_7_r.sign};
    end
  end

  assign pair_7 = valid_7_r && tag_7_r.on_grid &&
      (tag_7_r.carrier >= CARRIER_W'(unsigned'(PAIR_SPACING)));

  // Products with the grid carrier 12 below, two stages each
  vb_pilot_mult u_cr_pr (
      .i_clk    (i_clk),
      .i_a      (value_7_r.re),
      .i_b      (grid_value_r[GRID_LAG-1].re),
      .o_product(cr_pr)
  );

  vb_pilot_mult u_ci_pi (
      .i_clk    (i_clk),
      .i_a      (value_7_r.im),
      .i_b      (grid_value_r[GRID_LAG-1].im),
      .o_product(ci_pi)
  );

  vb_pilot_mult u_ci_pr (
      .i_clk    (i_clk),
      .i_a      (value_7_r.im),
      .i_b      (grid_value_r[GRID_LAG-1].re),
      .o_product(ci_pr)
  );

  vb_pilot_mult u_cr_pi (
      .i_clk    (i_clk),
      .i_a      (value_7_r.re),
      .i_b      (grid_value_r[GRID_LAG-1].im),
      .o_product(cr_pi)
  );

  assign pair_re_sum = SUM_W'(cr_pr) + SUM_W'(ci_pi) + SUM_W'(1 << (Z_SHIFT - 1));
  assign pair_im_sum = SUM_W'(ci_pr) - SUM_W'(cr_pi) + SUM_W'(1 << (Z_SHIFT - 1));

  always_ff @(posedge i_clk) begin
    pair_re_r <= Z_W'(pair_re_sum >>> Z_SHIFT);
    pair_im_r <= Z_W'(pair_im_sum >>> Z_SHIFT);
    flip_8_r  <= tag_7_r.sign ^ grid_sign_r[GRID_LAG-1];
    flip_9_r  <= flip_8_r;
    flip_10_r <= flip_9_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_8_r  <= 1'b0;
      pair_9_r  <= 1'b0;
      pair_10_r <= 1'b0;
    end else begin
      pair_8_r  <= pair_7;
      pair_9_r  <= pair_8_r;
      pair_10_r <= pair_9_r;
    end
  end

  // Continual-pilot flags from eight carriers ahead of the accumulators to
  // eight behind. Bit i belongs to the carrier i + 1 cycles behind the walker.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cp_line_r <= '0;
    end else begin
      cp_line_r <= {cp_line_r[CP_LINE_W-2:0], i_cp_enter};
    end
  end

  assign cp_window = cp_line_r[WINDOW_LOW+:CFO_OFFSETS];

  always_ff @(posedge i_clk) begin
    done_last_r <= acc_tag_r.last;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_7_r    <= 1'b0;
      valid_8_r    <= 1'b0;
      valid_9_r    <= 1'b0;
      acc_valid_r  <= 1'b0;
      done_valid_r <= 1'b0;
    end else begin
      valid_7_r    <= i_active && i_valid_6;
      valid_8_r    <= valid_7_r;
      valid_9_r    <= valid_8_r;
      acc_valid_r  <= valid_9_r;
      done_valid_r <= acc_valid_r;
    end
  end

  // Accumulators
  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      energy_acc_r   <= '0;
      coherent_acc_r <= '0;
      cpe_acc_r      <= '0;
      power_acc_r    <= '0;
      tps_acc_r      <= '0;
      cfo_acc_r      <= '0;
      upper_acc_r    <= '0;
      lower_acc_r    <= '0;
    end else begin
      if (acc_valid_r && acc_tag_r.on_grid) begin
        energy_acc_r[acc_tag_r.offset_class] <=
          energy_acc_r[acc_tag_r.offset_class] + ENERGY_W'(energy_r);
      end
      // The reference signs differ, so the pair is subtracted
      if (pair_10_r) begin
        coherent_acc_r[acc_tag_r.offset_class].re <=
          coherent_acc_r[acc_tag_r.offset_class].re +
          (COHERENT_W'(pair_re_r) ^ {COHERENT_W{flip_10_r}}) + COHERENT_W'(flip_10_r);
        coherent_acc_r[acc_tag_r.offset_class].im <=
          coherent_acc_r[acc_tag_r.offset_class].im +
          (COHERENT_W'(pair_im_r) ^ {COHERENT_W{flip_10_r}}) + COHERENT_W'(flip_10_r);
      end
      if (acc_valid_r && acc_tag_r.continual) begin
        cpe_acc_r.re <= cpe_acc_r.re + CORR_W'(z_re_r);
        cpe_acc_r.im <= cpe_acc_r.im + CORR_W'(z_im_r);
        power_acc_r  <= power_acc_r + METRIC_W'(energy_r);
      end
      if (acc_valid_r && acc_tag_r.tps) begin
        tps_acc_r <= tps_acc_r + CORR_W'(z_re_r);
      end
      for (int shift = 0; shift < CFO_OFFSETS; shift++) begin
        if (acc_valid_r && cp_window[shift]) begin
          cfo_acc_r[shift].re <= cfo_acc_r[shift].re + CORR_W'(z_re_r);
          cfo_acc_r[shift].im <= cfo_acc_r[shift].im + CORR_W'(z_im_r);
        end
      end
      if (acc_valid_r && acc_tag_r.continual && (acc_tag_r.relative > 0)) begin
        upper_acc_r.re <= upper_acc_r.re + CORR_W'(z_re_r);
        upper_acc_r.im <= upper_acc_r.im + CORR_W'(z_im_r);
      end
      if (acc_valid_r && acc_tag_r.continual && (acc_tag_r.relative < 0)) begin
        lower_acc_r.re <= lower_acc_r.re + CORR_W'(z_re_r);
        lower_acc_r.im <= lower_acc_r.im + CORR_W'(z_im_r);
      end
    end
  end

  // Results
  always_comb begin
    best = 2'd0;
    for (int phase = 1; phase < SP_PHASES; phase++) begin
      if (energy_acc_r[phase] > energy_acc_r[best]) begin
        best = 2'(unsigned'(phase));
      end
    end
  end

  function automatic logic [CORR_W-1:0] absolute(logic signed [CORR_W-1:0] value);
    return $unsigned(value < 0 ? -value : value);
  endfunction

  // Both negations fold into one carry-save add, so |re| + |im| is a single adder
  function automatic logic [METRIC_W-1:0] magnitude(corr_t value);
    logic [CORR_W-1:0] re_flipped;
    logic [CORR_W-1:0] im_flipped;
    re_flipped = $unsigned(value.re) ^ {CORR_W{value.re[CORR_W-1]}};
    im_flipped = $unsigned(value.im) ^ {CORR_W{value.im[CORR_W-1]}};
    return re_flipped + im_flipped + METRIC_W'(value.re[CORR_W-1]) + METRIC_W'(value.im[CORR_W-1]);
  endfunction

  // Magnitude bits of both band halves
  always_comb begin
    half_bits = absolute(upper_acc_r.re);
    half_bits = half_bits | absolute(upper_acc_r.im);
    half_bits = half_bits | absolute(lower_acc_r.re);
    half_bits = half_bits | absolute(lower_acc_r.im);
  end

  // Finishing sequence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      finish_r <= '0;
    end else begin
      finish_r <= {finish_r[FINISH_STEPS-2:0], i_finish};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_finish) begin
      for (int shift = 0; shift < CFO_OFFSETS; shift++) begin
        cfo_metric_r[shift] <= magnitude(cfo_acc_r[shift]);
      end
      cpe_magnitude_r <= magnitude(cpe_acc_r);
      half_bits_r     <= half_bits;
    end
  end

  // Continual-pilot power of this and the previous measured symbol. The
  // previous sum is reset because it is a result after the first measurement.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      power_previous_r <= '0;
    end else if (i_finish) begin
      power_previous_r <= power_acc_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_finish) begin
      power_r <= power_acc_r + power_previous_r;
    end
  end

  // Phase decision, reset because the sequencer acts on it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      best_r     <= '0;
      mismatch_r <= 1'b0;
    end else if (i_finish) begin
      best_r     <= best;
      mismatch_r <= (best != i_expected_phase);
    end
  end

  // Both band halves scaled by one common shift into 16 bits
  always_comb begin
    half_shift = '0;
    for (int bit_index = SLOPE_IN_W - 1; bit_index < CORR_W; bit_index++) begin
      if (half_bits_r[bit_index]) begin
        half_shift = SLOPE_SHIFT_W'(unsigned'(bit_index - SLOPE_IN_W + 2));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (finish_r[0]) begin
      quality_r  <= cpe_magnitude_r;
      upper_re_r <= SLOPE_IN_W'(upper_acc_r.re >>> half_shift);
      upper_im_r <= SLOPE_IN_W'(upper_acc_r.im >>> half_shift);
      lower_re_r <= SLOPE_IN_W'(lower_acc_r.re >>> half_shift);
      lower_im_r <= SLOPE_IN_W'(lower_acc_r.im >>> half_shift);
    end
    if (finish_r[1]) begin
      ur_lr_r <= upper_re_r * lower_re_r;
      ui_li_r <= upper_im_r * lower_im_r;
      ui_lr_r <= upper_im_r * lower_re_r;
      ur_li_r <= upper_re_r * lower_im_r;
    end
    if (finish_r[2]) begin
      slope_r.re <= CORR_W'((slope_re_sum + (SLOPE_PRODUCT_W + 1)'(1)) >>> 1);
      slope_r.im <= CORR_W'((slope_im_sum + (SLOPE_PRODUCT_W + 1)'(1)) >>> 1);
    end
  end

  // Upper half times the conjugate of the lower half
  assign slope_re_sum = (SLOPE_PRODUCT_W + 1)'(ur_lr_r) + (SLOPE_PRODUCT_W + 1)'(ui_li_r);
  assign slope_im_sum = (SLOPE_PRODUCT_W + 1)'(ui_lr_r) - (SLOPE_PRODUCT_W + 1)'(ur_li_r);

  // Continual-pilot vote. Each pilot's product is turned by the quadrant of
  // the last common-phase sum and votes when four times its real part exceeds
  // the energy of the pilot in both symbols. The vote lags the accumulators
  // by a cycle, so the counts are taken one cycle after the finish.
  vb_pilot_mult u_pr_pr (
      .i_clk    (i_clk),
      .i_a      (previous_rotated.re),
      .i_b      (previous_rotated.re),
      .o_product(pr_pr)
  );

  vb_pilot_mult u_pi_pi (
      .i_clk    (i_clk),
      .i_a      (previous_rotated.im),
      .i_b      (previous_rotated.im),
      .o_product(pi_pi)
  );

  assign energy_previous_sum = SUM_W'(pr_pr) + SUM_W'(pi_pi) + SUM_W'(1 << (Z_SHIFT - 1));

  always_ff @(posedge i_clk) begin
    energy_previous_r <= $unsigned(Z_W'(energy_previous_sum >>> Z_SHIFT));
  end

  always_comb begin
    case (quadrant_r)
      2'd1: vote_value = (Z_W + 1)'(z_im_r);
      2'd2: vote_value = -(Z_W + 1)'(z_re_r);
      2'd3: vote_value = -(Z_W + 1)'(z_im_r);
      default: vote_value = (Z_W + 1)'(z_re_r);
    endcase
  end

  assign vote_pass = ((Z_W + 3)'(vote_value) <<< 2) > $signed(
      (Z_W + 3)'(energy_r) + (Z_W + 3)'(energy_previous_r)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      vote_valid_r <= 1'b0;
      vote_pass_r  <= 1'b0;
      vote_acc_r   <= '0;
      pilot_acc_r  <= '0;
    end else begin
      vote_valid_r <= acc_valid_r && acc_tag_r.continual;
      vote_pass_r  <= vote_pass;
      if (vote_valid_r) begin
        vote_acc_r  <= vote_acc_r + CP_COUNT_W'(vote_pass_r);
        pilot_acc_r <= pilot_acc_r + 1'b1;
      end
    end
  end

  // Quadrant of the finished common-phase sum, for the next measurement
  always_ff @(posedge i_clk) begin
    if (finish_r[0]) begin
      phase_re_r <= absolute(cpe_acc_r.re);
      phase_im_r <= absolute(cpe_acc_r.im);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quadrant_r <= '0;
    end else if (finish_r[1]) begin
      if (phase_re_r >= phase_im_r) begin
        quadrant_r <= cpe_acc_r.re[CORR_W-1] ? 2'd2 : 2'd0;
      end else begin
        quadrant_r <= cpe_acc_r.im[CORR_W-1] ? 2'd3 : 2'd1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (finish_r[0]) begin
      votes_r  <= vote_acc_r;
      pilots_r <= pilot_acc_r;
    end
  end

  assign o_votes          = votes_r;
  assign o_pilots         = pilots_r;
  assign o_last_done      = done_valid_r && done_last_r;
  assign o_phase_energy   = energy_acc_r;
  assign o_coherent       = coherent_acc_r;
  assign o_phase_best     = best_r;
  assign o_phase_mismatch = mismatch_r;
  assign o_cpe_corr       = cpe_acc_r;
  assign o_slope_corr     = slope_r;
  assign o_results_ready  = finish_r[FINISH_STEPS-1];
  assign o_tps_metric     = tps_acc_r;
  assign o_cfo_metric     = cfo_metric_r;
  assign o_quality        = quality_r;
  assign o_power          = power_r;

`ifndef SYNTHESIS
  default clocking checks_clock @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Checks
  ap_window_in_store :
  assert property (acc_valid_r && (cp_window != '0) |-> acc_tag_r.in_store)
  else $error("vb_pilot_meas: carrier %0d near a continual pilot is not stored", acc_tag_r.carrier);

  ap_pair_in_step :
  assert property (pair_10_r |-> acc_valid_r && acc_tag_r.on_grid)
  else $error("vb_pilot_meas: coherent pair out of step with the accumulators");

  ap_tps_in_store :
  assert property (i_valid_6 && i_active && i_tag_6.tps |-> i_tag_6.in_store)
  else $error("vb_pilot_meas: TPS carrier not stored");
`endif

endmodule
