// Reduction of one symbol's pilot metrics over the branches
//
// A start first decides which branches pass the lock test, comparing each
// branch's pilot quality with THRESH times its own pilot power in four stages
// (load, multiply, add, compare), its power with a sixteenth of its recent
// power, and its continual-pilot votes with the VOTE share of its pilots. The
// recent power follows every symbol whose ratio and vote pass, and one that
// fails the floor only when three quarters of its pilots vote, so a branch
// that steps down in level is taken back after a few symbols. It
// then sums every metric over those branches (all of them when none
// passes), picks the pilot phase, picks the strongest integer offset within
// the range, and turns the summed CPE and slope correlations into angles with
// one shared CORDIC. The phase is the class with the largest coherent pilot
// correlation when that one is clear, and the class with the largest energy
// otherwise. An energy winner that holds four times the energy of the
// weakest class is refused, because such a gap is the channel's gain per
// class and not the pilot boost. Done pulses when every result is valid;
// results hold until the next start.
module vb_loops_meas
  import vb_pkg::*;
  import vb_loops_pkg::*;
#(
    parameter int NUM_BRANCHES = 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_start,
    input logic i_clear,

    input logic      [NUM_BRANCHES-1:0][  SP_PHASES-1:0][METRIC_W-1:0] i_phase_energy,
    input coherent_t [NUM_BRANCHES-1:0][  SP_PHASES-1:0]               i_coherent,
    input logic      [NUM_BRANCHES-1:0][CFO_OFFSETS-1:0][METRIC_W-1:0] i_cfo_metric,
    input corr_t     [NUM_BRANCHES-1:0]                                i_cpe_corr,
    input corr_t     [NUM_BRANCHES-1:0]                                i_slope_corr,
    input logic      [NUM_BRANCHES-1:0][   METRIC_W-1:0]               i_tps_metric,
    input logic      [NUM_BRANCHES-1:0][   METRIC_W-1:0]               i_pilot_quality,
    input logic      [NUM_BRANCHES-1:0][   METRIC_W-1:0]               i_pilot_power,
    input logic      [NUM_BRANCHES-1:0][ CP_COUNT_W-1:0]               i_pilot_votes,
    input logic      [NUM_BRANCHES-1:0][ CP_COUNT_W-1:0]               i_pilot_count,
    input logic      [            15:0]                                i_lock_thresh,
    input logic      [             3:0]                                i_lock_vote,
    input logic      [             3:0]                                i_cfo_range,
    input logic      [             1:0]                                i_expected_phase,
    input logic                                                        i_tracking,

    output logic                           o_done,
    output logic        [NUM_BRANCHES-1:0] o_branch_ok,
    output logic                           o_good,
    output logic        [             1:0] o_phase_best,
    output logic                           o_phase_clear,
    output logic                           o_phase_refused,
    output logic signed [             4:0] o_integer_offset,
    output logic signed [     ANGLE_W-1:0] o_cpe_angle,
    output logic signed [     ANGLE_W-1:0] o_slope_angle,
    output logic signed [      METRIC_W:0] o_tps_sum
);

  localparam int SUM_W = METRIC_W + 1;
  localparam int XY_W = CORR_W + 1;
  localparam int SCAN_W = $clog2(CFO_OFFSETS + 1);
  localparam logic [SCAN_W-1:0] SCAN_CENTER = SCAN_W'(CFO_RANGE_MAX);
  localparam logic [3:0] RANGE_MAX = 4'(CFO_RANGE_MAX);
  localparam int THRESH_W = 16;
  localparam int POWER_HALF_W = METRIC_W / 2;
  localparam int PART_W = THRESH_W + POWER_HALF_W;
  localparam int BOUND_W = THRESH_W + METRIC_W;

  // A branch must also keep a sixteenth of its recent pilot power, and a new
  // pilot phase must beat the runner-up by a quarter
  localparam int FLOOR_SHIFT = 4;
  localparam int FLOOR_W = METRIC_W + FLOOR_SHIFT;
  localparam int MARGIN_W = SUM_W + 3;

  // A coherent winner is clear at twice the runner-up's ratio of magnitude to
  // energy and a ratio of at least 2/5
  localparam int COHERENT_SUM_W = COHERENT_W + 1;
  localparam int MAGNITUDE_W = COHERENT_SUM_W + 1;
  localparam int FACTOR_W = MAGNITUDE_W + 1;
  localparam int ENERGY_LOW_W = (SUM_W + 1) / 2;
  localparam int ENERGY_HIGH_W = SUM_W - ENERGY_LOW_W;
  localparam int CROSS_W = FACTOR_W + SUM_W;
  localparam int FLOOR_RATIO_W = MAGNITUDE_W + 3;

  // Steps of the ratio search. A compare issued at one step has its result four
  // steps later, and each compare needs the one before it.
  localparam int STEP_W = 5;
  localparam logic [STEP_W-1:0] STEP_PAIR_0 = 5'd1;
  localparam logic [STEP_W-1:0] STEP_PAIR_1 = 5'd2;
  localparam logic [STEP_W-1:0] STEP_PAIR_0_DONE = 5'd5;
  localparam logic [STEP_W-1:0] STEP_PAIR_1_DONE = 5'd6;
  localparam logic [STEP_W-1:0] STEP_WINNER = 5'd7;
  localparam logic [STEP_W-1:0] STEP_WINNER_DONE = 5'd11;
  localparam logic [STEP_W-1:0] STEP_RUNNER = 5'd12;
  localparam logic [STEP_W-1:0] STEP_FLOOR = 5'd13;
  localparam logic [STEP_W-1:0] STEP_RUNNER_DONE = 5'd16;
  localparam logic [STEP_W-1:0] STEP_MARGIN = 5'd17;
  localparam logic [STEP_W-1:0] STEP_LAST = 5'd21;

  // VOTE is in sixteenths of the continual pilots
  localparam int VOTE_W = 4;
  localparam int VOTE_BOUND_W = CP_COUNT_W + VOTE_W;

  // A floor failure moves the recent power only when three quarters of the
  // pilots vote. The share is fixed, whatever VOTE is, and far above the 1/4
  // that noise gives, so that a tone on one pilot cannot walk the floor down.
  localparam int STEP_VOTE_W = CP_COUNT_W + 2;

  // THRESH is the ratio of quality to mean power in units of 2^-12, and
  // the power input is the sum over two symbols, hence 13
  localparam int RATIO_SHIFT = 13;

  typedef enum logic [3:0] {
    M_IDLE,
    M_LOCK_LOAD,
    M_LOCK_MULTIPLY,
    M_LOCK_ADD,
    M_LOCK_COMPARE,
    M_SUM,
    M_PHASE_PAIR,
    M_PHASE_BEST,
    M_SCAN,
    M_CPE,
    M_SLOPE
  } meas_state_e;

  meas_state_e state_r, state_nxt;
  logic done_r, done_nxt;
  logic [NUM_BRANCHES-1:0] branch_ok_r, branch_ok_nxt;
  logic [NUM_BRANCHES-1:0] follow_r, follow_nxt;
  logic [NUM_BRANCHES-1:0] include_r, include_nxt;
  logic good_r, good_nxt;
  logic [SP_PHASES-1:0][SUM_W-1:0] energy_r, energy_nxt;
  logic signed [XY_W-1:0] cpe_re_r, cpe_re_nxt, cpe_im_r, cpe_im_nxt;
  logic signed [XY_W-1:0] slope_re_r, slope_re_nxt, slope_im_r, slope_im_nxt;
  logic signed [SUM_W-1:0] tps_sum_r, tps_sum_nxt;
  logic [1:0][SUM_W-1:0] pair_val_r;
  logic [1:0][1:0] pair_idx_r;
  logic [NUM_BRANCHES-1:0][METRIC_W-1:0] scan_metric;
  logic [1:0] phase_best_r, phase_best_nxt;
  logic [SCAN_W-1:0] scan_idx_r, scan_idx_nxt;
  logic [SCAN_W-1:0] scan_last_r, scan_last_nxt;
  logic scan_feed_r, scan_feed_nxt;
  logic scan_valid_r;
  logic [SCAN_W-1:0] scan_pos_r;
  logic [SUM_W-1:0] scan_sum_r, scan_sum_nxt;
  logic scan_have_r, scan_have_nxt;
  logic [SUM_W-1:0] best_val_r, best_val_nxt;
  logic [SCAN_W-1:0] best_idx_r, best_idx_nxt;
  logic cordic_start_r, cordic_start_nxt;
  logic signed [XY_W-1:0] cordic_x_r, cordic_x_nxt, cordic_y_r, cordic_y_nxt;
  logic cordic_done;
  logic signed [ANGLE_W-1:0] cordic_angle;
  logic signed [ANGLE_W-1:0] cpe_angle_r, cpe_angle_nxt;
  logic signed [ANGLE_W-1:0] slope_angle_r, slope_angle_nxt;
  logic [3:0] cfo_range;
  logic [THRESH_W-1:0] thresh_r;
  logic [NUM_BRANCHES-1:0][METRIC_W-1:0] power_r;
  logic [NUM_BRANCHES-1:0][METRIC_W-1:0] quality_r;
  logic [NUM_BRANCHES-1:0][PART_W-1:0] bound_low_r;
  logic [NUM_BRANCHES-1:0][PART_W-1:0] bound_high_r;
  logic [NUM_BRANCHES-1:0][BOUND_W-1:0] bound_r;
  logic [NUM_BRANCHES-1:0][BOUND_W-1:0] quality_scaled;
  logic [NUM_BRANCHES-1:0][METRIC_W-1:0] power_avg_r;
  logic [NUM_BRANCHES-1:0] ratio_ok;
  logic [NUM_BRANCHES-1:0] floor_ok;
  logic [VOTE_W-1:0] vote_r;
  logic [NUM_BRANCHES-1:0][CP_COUNT_W-1:0] votes_r;
  logic [NUM_BRANCHES-1:0][CP_COUNT_W-1:0] pilots_r;
  logic [NUM_BRANCHES-1:0][VOTE_BOUND_W-1:0] vote_bound_r;
  logic [NUM_BRANCHES-1:0] vote_ok;
  logic [NUM_BRANCHES-1:0] step_vote_ok;
  logic [1:0][SUM_W-1:0] pair_low_r;
  logic [SUM_W-1:0] phase_top_r, phase_second_r;
  logic phase_clear_r, phase_clear_nxt;
  logic phase_refused_r, phase_refused_nxt;
  logic [1:0] energy_best_r;
  logic energy_clear_r;

  // Expected class in tracking
  logic [1:0] expected_r;
  logic tracking_r;
  logic [SUM_W-1:0] weakest_energy_r;
  logic energy_refused_r;

  // Coherent decision, free running behind the branch sums
  logic [SP_PHASES-1:0][COHERENT_SUM_W-1:0] coherent_re_nxt, coherent_im_nxt;
  logic [SP_PHASES-1:0][COHERENT_SUM_W-1:0] coherent_re_r, coherent_im_r;
  logic [SP_PHASES-1:0][COHERENT_SUM_W-1:0] coherent_abs_re_r, coherent_abs_im_r;
  logic [SP_PHASES-1:0][MAGNITUDE_W-1:0] magnitude_r;
  logic [STEP_W-1:0] step_r;
  logic [1:0] left_index, right_index;
  logic [MAGNITUDE_W-1:0] left_magnitude_r;
  logic [FACTOR_W-1:0] right_magnitude_r;
  logic [SUM_W-1:0] left_energy_r, right_energy_r;
  logic [FACTOR_W+ENERGY_LOW_W-1:0] left_low_r, right_low_r;
  logic [FACTOR_W+ENERGY_HIGH_W-1:0] left_high_r, right_high_r;
  logic [CROSS_W-1:0] left_cross_r, right_cross_r;
  logic left_greater_r, left_at_least_r;
  logic [1:0][1:0] ratio_winner_r, ratio_loser_r;
  logic [1:0] runner_low_r, runner_other_r, runner_r;
  logic coherent_floor_r;
  logic [1:0] coherent_best_r;
  logic coherent_clear_r;
  logic coherent_confirm_r;
  logic coherent_keep;

  assign cfo_range = (i_cfo_range > RANGE_MAX) ? RANGE_MAX : i_cfo_range;

  // Offset metric under the scan, one mux per branch ahead of the sums
  always_comb begin
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      scan_metric[b] = (scan_idx_r < SCAN_W'(CFO_OFFSETS)) ? i_cfo_metric[b][scan_idx_r] : '0;
    end
  end

  // Branch sums
  always_comb begin
    energy_nxt = '0;
    coherent_re_nxt = '0;
    coherent_im_nxt = '0;
    cpe_re_nxt = '0;
    cpe_im_nxt = '0;
    slope_re_nxt = '0;
    slope_im_nxt = '0;
    tps_sum_nxt = '0;
    scan_sum_nxt = '0;
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      if (include_r[b]) begin
        for (int p = 0; p < SP_PHASES; p++) begin
          energy_nxt[p] = energy_nxt[p] + SUM_W'(i_phase_energy[b][p]);
          coherent_re_nxt[p] = coherent_re_nxt[p] + COHERENT_SUM_W'(i_coherent[b][p].re);
          coherent_im_nxt[p] = coherent_im_nxt[p] + COHERENT_SUM_W'(i_coherent[b][p].im);
        end
        cpe_re_nxt   = cpe_re_nxt + XY_W'(i_cpe_corr[b].re);
        cpe_im_nxt   = cpe_im_nxt + XY_W'(i_cpe_corr[b].im);
        slope_re_nxt = slope_re_nxt + XY_W'(i_slope_corr[b].re);
        slope_im_nxt = slope_im_nxt + XY_W'(i_slope_corr[b].im);
        tps_sum_nxt  = tps_sum_nxt + SUM_W'(signed'(i_tps_metric[b]));
        scan_sum_nxt = scan_sum_nxt + SUM_W'(scan_metric[b]);
      end
    end
  end

  always_comb begin
    state_nxt = state_r;
    done_nxt = 1'b0;
    branch_ok_nxt = branch_ok_r;
    follow_nxt = follow_r;
    include_nxt = include_r;
    good_nxt = good_r;
    phase_best_nxt = phase_best_r;
    phase_clear_nxt = phase_clear_r;
    phase_refused_nxt = phase_refused_r;
    scan_idx_nxt = scan_idx_r;
    scan_last_nxt = scan_last_r;
    scan_feed_nxt = 1'b0;
    scan_have_nxt = scan_have_r;
    best_val_nxt = best_val_r;
    best_idx_nxt = best_idx_r;
    cordic_start_nxt = 1'b0;
    cordic_x_nxt = cordic_x_r;
    cordic_y_nxt = cordic_y_r;
    cpe_angle_nxt = cpe_angle_r;
    slope_angle_nxt = slope_angle_r;

    case (state_r)
      M_IDLE: begin
        if (i_start) begin
          state_nxt = M_LOCK_LOAD;
        end
      end
      M_LOCK_LOAD: state_nxt = M_LOCK_MULTIPLY;
      M_LOCK_MULTIPLY: state_nxt = M_LOCK_ADD;
      M_LOCK_ADD: state_nxt = M_LOCK_COMPARE;
      M_LOCK_COMPARE: begin
        // Strictly greater, so a silent branch (quality and power 0) never passes
        for (int b = 0; b < NUM_BRANCHES; b++) begin
          branch_ok_nxt[b] = ratio_ok[b] && floor_ok[b] && vote_ok[b];
          follow_nxt[b] = ratio_ok[b] && vote_ok[b] && (floor_ok[b] || step_vote_ok[b]);
        end
        good_nxt = |branch_ok_nxt;
        include_nxt = (|branch_ok_nxt) ? branch_ok_nxt : '1;
        scan_idx_nxt = SCAN_CENTER - SCAN_W'(cfo_range);
        scan_last_nxt = SCAN_CENTER + SCAN_W'(cfo_range);
        scan_have_nxt = 1'b0;
        state_nxt = M_SUM;
      end
      M_SUM: state_nxt = M_PHASE_PAIR;
      M_PHASE_PAIR: state_nxt = M_PHASE_BEST;
      M_PHASE_BEST: begin
        scan_feed_nxt = 1'b1;
        state_nxt = M_SCAN;
      end
      M_SCAN: begin
        // Branch sum at scan_idx, compare one cycle later
        if (scan_feed_r) begin
          if (scan_idx_r == scan_last_r) begin
            scan_feed_nxt = 1'b0;
          end else begin
            scan_feed_nxt = 1'b1;
            scan_idx_nxt  = scan_idx_r + 1'b1;
          end
        end
        if (scan_valid_r && (!scan_have_r || (scan_sum_r > best_val_r))) begin
          scan_have_nxt = 1'b1;
          best_val_nxt  = scan_sum_r;
          best_idx_nxt  = scan_pos_r;
        end
        if (!scan_feed_r && !scan_valid_r) begin
          cordic_start_nxt = 1'b1;
          cordic_x_nxt = cpe_re_r;
          cordic_y_nxt = cpe_im_r;
          state_nxt = M_CPE;
        end
      end
      M_CPE: begin
        if (cordic_done) begin
          cpe_angle_nxt = cordic_angle;
          cordic_start_nxt = 1'b1;
          cordic_x_nxt = slope_re_r;
          cordic_y_nxt = slope_im_r;
          state_nxt = M_SLOPE;
        end
      end
      M_SLOPE: begin
        if (cordic_done) begin
          slope_angle_nxt = cordic_angle;
          phase_best_nxt = coherent_keep ? coherent_best_r : energy_best_r;
          phase_clear_nxt = coherent_keep || (energy_clear_r && !energy_refused_r);
          phase_refused_nxt = !coherent_keep && energy_refused_r;
          done_nxt = 1'b1;
          state_nxt = M_IDLE;
        end
      end
      default: state_nxt = M_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= M_IDLE;
      done_r <= 1'b0;
      branch_ok_r <= '0;
      follow_r <= '0;
      include_r <= '0;
      good_r <= 1'b0;
      phase_best_r <= '0;
      phase_clear_r <= 1'b0;
      phase_refused_r <= 1'b0;
      scan_idx_r <= '0;
      scan_last_r <= '0;
      scan_feed_r <= 1'b0;
      scan_valid_r <= 1'b0;
      scan_have_r <= 1'b0;
      cordic_start_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      done_r <= done_nxt;
      branch_ok_r <= branch_ok_nxt;
      follow_r <= follow_nxt;
      include_r <= include_nxt;
      good_r <= good_nxt;
      phase_best_r <= phase_best_nxt;
      phase_clear_r <= phase_clear_nxt;
      phase_refused_r <= phase_refused_nxt;
      scan_idx_r <= scan_idx_nxt;
      scan_last_r <= scan_last_nxt;
      scan_feed_r <= scan_feed_nxt;
      scan_valid_r <= scan_feed_r;
      scan_have_r <= scan_have_nxt;
      cordic_start_r <= cordic_start_nxt;
    end
  end

  // Lock bound THRESH * power. The operands are registered first, because the
  // half products do not fit one cycle behind the input ports.
  always_ff @(posedge i_clk) begin
    if (state_r == M_LOCK_LOAD) begin
      thresh_r  <= i_lock_thresh;
      power_r   <= i_pilot_power;
      quality_r <= i_pilot_quality;
      vote_r    <= i_lock_vote;
      votes_r   <= i_pilot_votes;
      pilots_r  <= i_pilot_count;
      expected_r <= i_expected_phase;
      tracking_r <= i_tracking;
    end
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      if (state_r == M_LOCK_MULTIPLY) begin
        bound_low_r[b]  <= thresh_r * power_r[b][POWER_HALF_W-1:0];
        bound_high_r[b] <= thresh_r * power_r[b][METRIC_W-1:POWER_HALF_W];
        vote_bound_r[b] <= vote_r * pilots_r[b];
      end
      if (state_r == M_LOCK_ADD) begin
        bound_r[b] <= (BOUND_W'(bound_high_r[b]) << POWER_HALF_W) + BOUND_W'(bound_low_r[b]);
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      quality_scaled[b] = BOUND_W'(quality_r[b]) << RATIO_SHIFT;
      ratio_ok[b] = quality_scaled[b] > bound_r[b];
      floor_ok[b] = (FLOOR_W'(power_r[b]) << FLOOR_SHIFT) >= FLOOR_W'(power_avg_r[b]);
      vote_ok[b] = (VOTE_BOUND_W'(votes_r[b]) << VOTE_W) >= vote_bound_r[b];
      step_vote_ok[b] = (STEP_VOTE_W'(votes_r[b]) << 2) >=
          (STEP_VOTE_W'(pilots_r[b]) << 1) + STEP_VOTE_W'(pilots_r[b]);
    end
  end

  // Recent pilot power, halved towards the power of every symbol whose ratio
  // and vote pass. A floor failure is followed only on the stricter vote, so
  // that a real step down is taken back while a tone left on a pilot is not.
  // It starts from 0 after a restart, so the first symbols pass the floor.
  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      if (!i_rst_n || i_clear) begin
        power_avg_r[b] <= '0;
      end else if ((state_r == M_SUM) && follow_r[b]) begin
        power_avg_r[b] <= METRIC_W'(({1'b0, power_avg_r[b]} + {1'b0, power_r[b]}) >> 1);
      end
    end
  end

  // Datapath registers qualified by the state above
  always_ff @(posedge i_clk) begin
    if (state_r == M_SUM) begin
      energy_r <= energy_nxt;
      coherent_re_r <= coherent_re_nxt;
      coherent_im_r <= coherent_im_nxt;
      cpe_re_r <= cpe_re_nxt;
      cpe_im_r <= cpe_im_nxt;
      slope_re_r <= slope_re_nxt;
      slope_im_r <= slope_im_nxt;
      tps_sum_r <= tps_sum_nxt;
    end
    for (int pair = 0; pair < 2; pair++) begin
      if (energy_r[2*pair+1] > energy_r[2*pair]) begin
        pair_val_r[pair] <= energy_r[2*pair+1];
        pair_low_r[pair] <= energy_r[2*pair];
        pair_idx_r[pair] <= {pair[0], 1'b1};
      end else begin
        pair_val_r[pair] <= energy_r[2*pair];
        pair_low_r[pair] <= energy_r[2*pair+1];
        pair_idx_r[pair] <= {pair[0], 1'b0};
      end
    end

    // Phase margin, best times 4 against the runner-up times 5
    if (state_r == M_PHASE_BEST) begin
      energy_best_r <= (pair_val_r[1] > pair_val_r[0]) ? pair_idx_r[1] : pair_idx_r[0];
      if (pair_val_r[1] > pair_val_r[0]) begin
        phase_top_r <= pair_val_r[1];
        phase_second_r <= (pair_low_r[1] > pair_val_r[0]) ? pair_low_r[1] : pair_val_r[0];
      end else begin
        phase_top_r <= pair_val_r[0];
        phase_second_r <= (pair_low_r[0] > pair_val_r[1]) ? pair_low_r[0] : pair_val_r[1];
      end
    end
    energy_clear_r <= (MARGIN_W'(phase_top_r) << 2) >=
        (MARGIN_W'(phase_second_r) << 2) + MARGIN_W'(phase_second_r);

    // Energy winner against the weakest class, ready two cycles after
    // M_PHASE_BEST
    weakest_energy_r <= (pair_low_r[1] < pair_low_r[0]) ? pair_low_r[1] : pair_low_r[0];
    energy_refused_r <= MARGIN_W'(phase_top_r) >= (MARGIN_W'(weakest_energy_r) << 2);
    scan_sum_r <= scan_sum_nxt;
    scan_pos_r <= scan_idx_r;
    best_val_r <= best_val_nxt;
    best_idx_r <= best_idx_nxt;
    cordic_x_r <= cordic_x_nxt;
    cordic_y_r <= cordic_y_nxt;
    cpe_angle_r <= cpe_angle_nxt;
    slope_angle_r <= slope_angle_nxt;
  end

  function automatic logic [COHERENT_SUM_W-1:0] absolute_sum(logic [COHERENT_SUM_W-1:0] value);
    return value[COHERENT_SUM_W-1] ? -value : value;
  endfunction

  // Coherent magnitudes, max(|re|, |im|) + min(|re|, |im|) / 2, ready two
  // cycles after the branch sums
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < SP_PHASES; p++) begin
      coherent_abs_re_r[p] <= absolute_sum(coherent_re_r[p]);
      coherent_abs_im_r[p] <= absolute_sum(coherent_im_r[p]);
      if (coherent_abs_re_r[p] >= coherent_abs_im_r[p]) begin
        magnitude_r[p] <= MAGNITUDE_W'(coherent_abs_re_r[p]) + MAGNITUDE_W'(coherent_abs_im_r[p] >> 1);
      end else begin
        magnitude_r[p] <= MAGNITUDE_W'(coherent_abs_im_r[p]) + MAGNITUDE_W'(coherent_abs_re_r[p] >> 1);
      end
    end
  end

  // Ratio search, Q[a] * E[b] against Q[b] * E[a] on one shared compare
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= '0;
    end else if (state_r == M_PHASE_BEST) begin
      step_r <= STEP_PAIR_0;
    end else if (step_r == STEP_LAST) begin
      step_r <= '0;
    end else if (step_r != '0) begin
      step_r <= step_r + 1'b1;
    end
  end

  always_comb begin
    case (step_r)
      STEP_PAIR_0: begin
        left_index  = 2'd1;
        right_index = 2'd0;
      end
      STEP_PAIR_1: begin
        left_index  = 2'd3;
        right_index = 2'd2;
      end
      STEP_WINNER: begin
        left_index  = ratio_winner_r[1];
        right_index = ratio_winner_r[0];
      end
      STEP_RUNNER: begin
        left_index  = runner_low_r;
        right_index = runner_other_r;
      end
      default: begin
        left_index  = coherent_best_r;
        right_index = runner_r;
      end
    endcase
  end

  // Operands, split products, cross products, compare
  always_ff @(posedge i_clk) begin
    left_magnitude_r <= magnitude_r[left_index];
    left_energy_r <= energy_r[left_index];
    right_energy_r <= energy_r[right_index];
    right_magnitude_r <= (step_r == STEP_MARGIN) ? {magnitude_r[right_index], 1'b0} :
        FACTOR_W'(magnitude_r[right_index]);

    left_low_r <= FACTOR_W'(left_magnitude_r) * right_energy_r[ENERGY_LOW_W-1:0];
    left_high_r <= FACTOR_W'(left_magnitude_r) * right_energy_r[SUM_W-1:ENERGY_LOW_W];
    right_low_r <= right_magnitude_r * left_energy_r[ENERGY_LOW_W-1:0];
    right_high_r <= right_magnitude_r * left_energy_r[SUM_W-1:ENERGY_LOW_W];

    left_cross_r <= (CROSS_W'(left_high_r) << ENERGY_LOW_W) + CROSS_W'(left_low_r);
    right_cross_r <= (CROSS_W'(right_high_r) << ENERGY_LOW_W) + CROSS_W'(right_low_r);

    left_greater_r <= left_cross_r > right_cross_r;
    left_at_least_r <= left_cross_r >= right_cross_r;
  end

  // Results of the compares
  always_ff @(posedge i_clk) begin
    if (step_r == STEP_PAIR_0_DONE) begin
      ratio_winner_r[0] <= left_greater_r ? 2'd1 : 2'd0;
      ratio_loser_r[0]  <= left_greater_r ? 2'd0 : 2'd1;
    end
    if (step_r == STEP_PAIR_1_DONE) begin
      ratio_winner_r[1] <= left_greater_r ? 2'd3 : 2'd2;
      ratio_loser_r[1]  <= left_greater_r ? 2'd2 : 2'd3;
    end
    if (step_r == STEP_WINNER_DONE) begin
      coherent_best_r <= left_greater_r ? ratio_winner_r[1] : ratio_winner_r[0];
      runner_low_r    <= left_greater_r ? ratio_loser_r[1] : ratio_loser_r[0];
      runner_other_r  <= left_greater_r ? ratio_winner_r[0] : ratio_winner_r[1];
    end
    if (step_r == STEP_FLOOR) begin
      coherent_floor_r <= (FLOOR_RATIO_W'(magnitude_r[coherent_best_r]) << 2) +
          FLOOR_RATIO_W'(magnitude_r[coherent_best_r]) >=
          (FLOOR_RATIO_W'(energy_r[coherent_best_r]) << 1);
    end
    if (step_r == STEP_RUNNER_DONE) begin
      runner_r <= left_greater_r ? runner_low_r : runner_other_r;
    end
    if (step_r == STEP_LAST) begin
      coherent_clear_r <= left_at_least_r && coherent_floor_r;
      coherent_confirm_r <= tracking_r && (coherent_best_r == expected_r);
    end
  end

  // A refused energy winner in tracking leaves the expected class when that
  // class has the largest ratio, clear or not
  assign coherent_keep = coherent_clear_r || (energy_refused_r && coherent_confirm_r);

  vb_loops_cordic #(
      .IN_W   (XY_W),
      .ANGLE_W(ANGLE_W)
  ) u_cordic (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(cordic_start_r),
      .i_x    (cordic_x_r),
      .i_y    (cordic_y_r),
      .o_done (cordic_done),
      .o_angle(cordic_angle)
  );

  assign o_done = done_r;
  assign o_branch_ok = branch_ok_r;
  assign o_good = good_r;
  assign o_phase_best = phase_best_r;
  assign o_phase_clear = phase_clear_r;
  assign o_phase_refused = phase_refused_r;
  assign o_integer_offset = signed'(best_idx_r) - signed'(SCAN_CENTER);
  assign o_cpe_angle = cpe_angle_r;
  assign o_slope_angle = slope_angle_r;
  assign o_tps_sum = tps_sum_r;

  // Checks
`ifndef SYNTHESIS
  ap_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (state_r == M_IDLE))
  else $error("vb_loops_meas: start while a measurement is reduced");

  ap_offset_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> (o_integer_offset <= $signed(
      {1'b0, cfo_range}
  )) && (o_integer_offset >= -$signed(
      {1'b0, cfo_range}
  )))
  else $error("vb_loops_meas: integer offset %0d outside the range", o_integer_offset);

  ap_coherent_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_nxt |-> (step_r == '0))
  else $error("vb_loops_meas: coherent phase decision not finished at the done pulse");

  ap_refused_no_slip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done && !coherent_clear_r && energy_refused_r |->
      !o_phase_clear || (tracking_r && (o_phase_best == expected_r)))
  else $error("vb_loops_meas: refused energy winner %0d taken as a clear phase", o_phase_best);

  ap_clear_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |=> (power_avg_r == '0))
  else $error("vb_loops_meas: lock-floor power left by a restart");
`endif

endmodule
