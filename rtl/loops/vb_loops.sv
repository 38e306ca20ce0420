// Acquisition and tracking loops
//
// From cold we wait for the guard correlator, set the NCO from its fractional
// offset and place the windows, then use measurement-only symbols to find the
// integer carrier offset, the scattered-pilot phase and a first sampling
// offset. In tracking every measured symbol is checked for a pilot-phase slip,
// gets its final descriptor, drives the carrier and sampling PI loops and the
// TPS demodulator, and counts towards lock or lock loss. Each measurement is
// processed by a short sequence of steps before it is acknowledged.
module vb_loops
  import vb_pkg::*;
  import vb_loops_pkg::*;
#(
    parameter int NUM_BRANCHES = 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_run,

    // Guard correlator
    input  logic                      i_valid,
    input  logic                      i_det_valid,
    input  fft_mode_e                 i_det_mode,
    input  guard_e                    i_det_guard,
    input  logic                      i_sym_start,
    input  logic signed [ANGLE_W-1:0] i_frac_cfo,
    output logic                      o_gisync_restart,

    // Windows and measurement hand-off
    output logic      o_win_start,
    output sym_desc_t o_win_desc,
    input  logic      i_meas_valid,
    input  sym_desc_t i_meas_desc,
    output logic      o_meas_ack,
    output logic      o_meas_keep,
    output sym_desc_t o_meas_desc,
    output logic      o_flush,

    // Pilot metrics per branch, valid from the measurement hand-off to the ack
    input logic [NUM_BRANCHES-1:0][SP_PHASES-1:0][METRIC_W-1:0] i_phase_energy,
    input coherent_t [NUM_BRANCHES-1:0][SP_PHASES-1:0] i_coherent,
    input logic [NUM_BRANCHES-1:0][CFO_OFFSETS-1:0][METRIC_W-1:0] i_cfo_metric,
    input corr_t [NUM_BRANCHES-1:0] i_cpe_corr,
    input corr_t [NUM_BRANCHES-1:0] i_slope_corr,
    input logic [NUM_BRANCHES-1:0][METRIC_W-1:0] i_tps_metric,
    input logic [NUM_BRANCHES-1:0][METRIC_W-1:0] i_pilot_quality,
    input logic [NUM_BRANCHES-1:0][METRIC_W-1:0] i_pilot_power,
    input logic [NUM_BRANCHES-1:0][CP_COUNT_W-1:0] i_pilot_votes,
    input logic [NUM_BRANCHES-1:0][CP_COUNT_W-1:0] i_pilot_count,

    // Registers
    input logic [ 3:0] i_cfo_range,
    input logic [ 7:0] i_meas_symbols,
    input logic [15:0] i_lock_thresh,
    input logic [ 3:0] i_lock_vote,
    input logic [ 7:0] i_lock_symbols,
    input logic [ 7:0] i_loss_symbols,
    input logic [ 4:0] i_cfo_kp_shift,
    input logic [ 4:0] i_cfo_ki_shift,
    input logic [ 4:0] i_sfo_kp_shift,
    input logic [ 4:0] i_sfo_ki_shift,
    input logic [11:0] i_backoff,
    input logic [11:0] i_margin,
    input logic [15:0] i_tps_sync,

    // Grid searches of the tap estimators
    input logic                                             i_taps_on,
    input logic                                             i_taps_next,
    input logic        [NUM_BRANCHES-1:0]                   i_search_start,
    input logic                                             i_search_grid,
    input logic        [NUM_BRANCHES-1:0]                   i_search_done,
    input sym_desc_t                                        i_search_desc,
    input logic signed [       TAU_W-1:0]                   i_search_tau_c,
    input logic        [NUM_BRANCHES-1:0]                   i_commit,
    input logic        [NUM_BRANCHES-1:0][FFT_LOG2_MAX-1:0] i_commit_delay,

    // Alias trial of the tap list
    output logic                                            o_alias_pending,
    output logic                                            o_alias_armed,
    output logic        [ALIAS_FROM_W-1:0]                  o_alias_from,
    input  logic                                            i_alias_done,
    input  logic                                            i_alias_wins,

    // Front end and interpolation centre
    output logic signed [PHASE_W-1:0] o_cfo,
    output logic signed [  SFO_W-1:0] o_sfo,
    output logic signed [       13:0] o_tau_c,
    output logic signed [       13:0] o_tau_c_1d,
    output logic        [ANGLE_W-1:0] o_cpe,
    output logic        [ RAMP_W-1:0] o_ramp,

    // Status and events
    output logic                          o_lock,
    output fft_mode_e                     o_mode,
    output guard_e                        o_guard,
    output logic                          o_mode_valid,
    output logic                          o_frame_sync,
    output acq_state_e                    o_acq_state,
    output logic       [NUM_BRANCHES-1:0] o_branch_ok,
    output logic       [FFT_LOG2_MAX-1:0] o_win_offset,
    output logic                          o_lock_loss,
    output logic                          o_slip,
    output logic                          o_tps_frame_valid,
    output logic       [    TPS_BITS-1:0] o_tps_bits,
    output logic       [    TPS_BITS-1:0] o_tps_mask
);

  localparam int SUM_W = METRIC_W + 1;
  localparam int ERR_W = 40;
  localparam logic [3:0] RUN_MAX = 4'd15;
  localparam logic [7:0] COUNT_MAX = 8'd255;
  localparam logic [7:0] ACQ_LIMIT = 8'(ACQ_SYMBOLS_MAX);
  localparam logic [TAG_W-1:0] TAG_ONE = TAG_W'(1);
  localparam int PRODUCT_W = ANGLE_W + GAIN_W + 1;
  localparam int GEAR_LEFT_W = 31;
  localparam logic [4:0] GEAR_MAX = 5'd31;
  localparam logic signed [PRODUCT_W-1:0] SLOPE_HALF = PRODUCT_W'(1 << (SLOPE_SHIFT - 1));
  localparam logic [3:0] SHIFT_8K = 4'(FFT_LOG2_MAX);
  localparam logic [3:0] SHIFT_2K = 4'(FFT_LOG2_2K);
  localparam logic [TAG_W-1:0] TAG_ADVANCE_MAX = TAG_W'(127);
  localparam int QP_SUM_W = METRIC_W + $clog2(NUM_BRANCHES + 1);
  localparam int QP_SCALED_W = QP_SUM_W + SLOPE_QUALITY_SHIFT;
  localparam logic signed [PRODUCT_W-1:0] SLOPE_RATE_HIGH = PRODUCT_W'(1 << SLOPE_RATE_LOG2);
  localparam logic signed [PRODUCT_W-1:0] SLOPE_RATE_LOW = -SLOPE_RATE_HIGH;
  localparam logic [TAG_W-1:0] EPOCH_GAP_MAX = TAG_W'(8);
  localparam logic [3:0] TRUST_TRAINED = 4'd8;
  localparam int RATE_TURNS_W = PRODUCT_W - SLOPE_RATE_LOG2;
  localparam int TRUST_W = ANGLE_W + TRUST_SHIFT + 1;
  localparam int PREDICT_W = RAMP_W + RAMP_SHIFT;
  localparam int PERIODS_LIMIT = 8;

  typedef enum logic [3:0] {
    P_IDLE,
    P_REDUCE,
    P_TAG,
    P_DECIDE,
    P_TPS,
    P_ACK
  } proc_state_e;

  // Acquisition state and front-end settings
  acq_state_e acq_r, acq_nxt;
  fft_mode_e mode_r, mode_nxt;
  guard_e guard_r, guard_nxt;
  logic mode_valid_r, mode_valid_nxt;
  logic det_low_seen_r, det_low_seen_nxt;
  logic restart_r, restart_nxt;
  logic flush_r, flush_nxt;
  logic arm_r, arm_nxt;

  // Symbol numbering
  logic [TAG_W-1:0] wseq_r, wseq_nxt;
  logic [TAG_W-1:0] tag_adj_r, tag_adj_nxt;
  logic [1:0] phase_off_r, phase_off_nxt;
  logic [EPOCH_W-1:0] epoch_r, epoch_nxt;
  logic [TAG_W-1:0] clean_from_r, clean_from_nxt;
  logic [TAG_W-1:0] last_raw_r, last_raw_nxt;
  logic have_raw_r, have_raw_nxt;
  logic [TAG_W-1:0] last_tag_r, last_tag_nxt;
  logic have_last_r, have_last_nxt;
  logic [3:0] clean_run_r, clean_run_nxt;
  logic [7:0] meas_count_r, meas_count_nxt;

  // Lock
  logic lock_r, lock_nxt;
  logic [7:0] good_run_r, good_run_nxt;
  logic [7:0] bad_run_r, bad_run_nxt;
  logic lock_loss_r, lock_loss_nxt;
  logic slip_r, slip_nxt;

  // Measurement processing
  proc_state_e proc_r, proc_nxt;
  sym_desc_t desc_in_r, desc_in_nxt;
  logic meas_start_r, meas_start_nxt;
  logic meas_done;
  logic [NUM_BRANCHES-1:0] branch_ok;
  logic good;
  logic [1:0] phase_best;
  logic phase_clear;
  logic phase_refused;
  logic phase_doubt_r, phase_doubt_nxt;
  logic signed [4:0] integer_offset;
  logic signed [ANGLE_W-1:0] cpe_angle;
  logic signed [ANGLE_W-1:0] slope_angle;
  logic signed [SUM_W-1:0] tps_sum;
  logic [TAG_W-1:0] tag_c_r, tag_c_nxt;
  logic clean_r, clean_nxt;
  logic slip_found_r, slip_found_nxt;
  logic [1:0] sym_phase_r, sym_phase_nxt;
  logic [EPOCH_W-1:0] sym_epoch_r, sym_epoch_nxt;
  logic keep_r, keep_nxt;
  logic signed [ANGLE_W-1:0] cpe_acc_r, cpe_acc_nxt;

  // Outputs to the sequencer
  logic meas_ack_r, meas_ack_nxt;
  logic meas_keep_r, meas_keep_nxt;
  sym_desc_t meas_desc_r, meas_desc_nxt;

  // Loop filters and TPS controls
  logic cfo_load, sfo_load;
  logic signed [PHASE_W-1:0] cfo_load_value;
  logic signed [  SFO_W-1:0] sfo_load_value;
  logic cfo_update_r, cfo_update_nxt;
  logic sfo_update_r, sfo_update_nxt;
  logic [4:0] sfo_gear_r, sfo_gear_nxt;
  logic [GEAR_LEFT_W-1:0] sfo_left_r, sfo_left_nxt;
  logic [4:0] sfo_ki_r;
  logic signed [ERR_W-1:0] cfo_error_r, cfo_error_nxt;
  logic signed [ERR_W-1:0] sfo_error_r, sfo_error_nxt;
  logic cfo_load_r, cfo_load_nxt;
  logic sfo_load_r, sfo_load_nxt;
  logic signed [PHASE_W-1:0] cfo_load_value_r, cfo_load_value_nxt;
  logic signed [SFO_W-1:0] sfo_load_value_r, sfo_load_value_nxt;
  logic tps_update_r, tps_update_nxt;
  logic signed [SUM_W-1:0] tps_metric_r, tps_metric_nxt;
  logic tps_gap_r, tps_gap_nxt;
  logic [6:0] tps_advance_r, tps_advance_nxt;
  logic tps_lose_r, tps_lose_nxt;
  logic loops_clear;
  logic [3:0] cfo_base_shift;

  // Window timing and the tap list
  logic win_armed;
  logic win_start;
  logic [FFT_LOG2_MAX-1:0] win_offset;
  logic start_valid;
  logic [FFT_LOG2_MAX-1:0] start_offset;
  logic list_new;
  /* verilator lint_off UNUSEDSIGNAL */
  // The tag, epoch, taps as found and count identify the list in simulation only
  logic list_valid;
  logic [TAG_W-1:0] list_tag;
  logic [EPOCH_W-1:0] list_epoch;
  logic signed [TAU_W-1:0] list_earliest;
  logic signed [TAU_W-1:0] list_latest;
  logic [TAP_W-1:0] list_count;
  /* verilator lint_on UNUSEDSIGNAL */
  fft_mode_e list_mode;
  logic [FFT_LOG2_MAX-1:0] list_offset;
  logic signed [TAU_W-1:0] list_target;

  // TPS outputs
  logic frame_sync;
  logic [SYM_IN_FRAME_W-1:0] sym_in_frame;
  logic [FRAME_CNT_W-1:0] frame_cnt;

  // Derived values of the current measurement
  logic [TAG_W-1:0] raw_tag;
  logic [TAG_W-1:0] clean_age;
  logic consecutive_raw;
  logic [3:0] clean_run_new;
  logic [7:0] meas_count_new;
  logic [1:0] expected_phase;
  logic [1:0] meas_expected_phase;
  logic [1:0] slip_steps;
  logic gap;
  logic new_epoch;
  logic [TAG_W-1:0] tag_step;
  logic signed [PHASE_W-1:0] integer_increment;
  logic signed [PHASE_W-1:0] frac_increment;
  logic signed [SFO_W-1:0] first_sfo;
  logic signed [PRODUCT_W-1:0] cfo_product_r;
  logic signed [PRODUCT_W-1:0] slope_product_r;
  logic [RAMP_W-1:0] ramp_acc_r;
  logic [RAMP_W-1:0] ramp_acc_nxt;

  // Timing ramp: prediction from the trusted slope, and the slope confirmed one symbol late
  logic [TAG_W-1:0] periods_r, periods_nxt;
  logic signed [TRUST_W-1:0] trust_r, trust_nxt;
  logic [3:0] trust_count_r, trust_count_nxt;
  logic trust_trained;
  logic signed [ANGLE_W-1:0] slope_held_angle_r, slope_held_angle_nxt;
  logic [PREDICT_W-1:0] predict_r;
  logic [PREDICT_W-1:0] predict_scaled_r;
  logic signed [ANGLE_W-1:0] slope_residual;
  logic signed [ANGLE_W+INV_D_W:0] residual_scaled_r;
  logic [RAMP_W-1:0] ramp_step_r;
  logic [RAMP_W-1:0] ramp_predict_r;
  logic [RAMP_W-1:0] ramp_base;
  logic [RAMP_W-1:0] ramp_alt_r, ramp_alt_nxt;
  logic ramp_pending_r, ramp_pending_nxt;
  logic ramp_before_r, ramp_before_nxt;

  // Slope check of the sampling loop and the timing ramp
  logic [NUM_BRANCHES-1:0] slope_branches;
  logic [QP_SUM_W-1:0] quality_sum_r;
  logic [QP_SUM_W-1:0] power_sum_r;
  logic [QP_SCALED_W-1:0] quality_scaled_r;
  logic [QP_SCALED_W-1:0] power_scaled_r;
  logic slope_coherent_r;
  logic slope_in_range;
  logic slope_usable;
  logic signed [RATE_TURNS_W-1:0] slope_rate_turns;
  logic signed [4:0] gap_periods;
  logic ramp_in_range;
  logic ramp_usable;
  logic slope_before_r, slope_before_nxt;
  logic slope_held_r, slope_held_nxt;
  logic signed [ERR_W-1:0] slope_held_error_r, slope_held_error_nxt;

  assign cfo_base_shift = (mode_r == MODE_8K) ? SHIFT_8K : SHIFT_2K;
  assign loops_clear = restart_r || (acq_r == ACQ_COLD);

  // Per-symbol numbers
  assign raw_tag = desc_in_r.tag;
  assign clean_age = raw_tag - clean_from_r;
  assign consecutive_raw = have_raw_r && (raw_tag == last_raw_r + TAG_ONE);
  assign expected_phase = tag_c_r[1:0] + phase_off_r;
  assign slip_steps = phase_best - expected_phase;
  assign meas_expected_phase = raw_tag[1:0] + tag_adj_r[1:0] + phase_off_r;
  assign tag_step = tag_c_r - last_tag_r;
  assign gap = !have_last_r || (tag_step != TAG_ONE);

  // Dropped windows and slips keep the epoch. Until the trusted slope has taken
  // TRUST_TRAINED updates the ramp predicts no drift, so a gap of more than
  // EPOCH_GAP_MAX windows could pass half a turn of the slope and carry the held
  // pilots a turn off. Such a gap starts an epoch.
  assign trust_trained = (trust_count_r == TRUST_TRAINED);
  assign new_epoch = !have_last_r || (!trust_trained && (periods_r > EPOCH_GAP_MAX));

  always_comb begin
    if (!clean_age[TAG_W-1]) begin
      clean_run_new = (consecutive_raw && (clean_run_r != '0)) ?
          ((clean_run_r == RUN_MAX) ? RUN_MAX : clean_run_r + 1'b1) : 4'd1;
    end else begin
      clean_run_new = '0;
    end
    meas_count_new = (meas_count_r == COUNT_MAX) ? COUNT_MAX : meas_count_r + 1'b1;
  end

  // Carrier offset of one whole carrier is 2^(24 - log2 N) per sample
  always_comb begin
    integer_increment = (mode_r == MODE_8K) ?
        PHASE_W'(integer_offset) <<< (PHASE_W - FFT_LOG2_MAX) :
        PHASE_W'(integer_offset) <<< (PHASE_W - FFT_LOG2_2K);
  end

  // Fractional offset, the angle over N samples spread over each sample
  always_comb begin
    logic signed [PHASE_W-1:0] wide;
    wide = PHASE_W'(i_frac_cfo);
    if (i_det_mode == MODE_8K) begin
      frac_increment = (wide + PHASE_W'(16)) >>> (FFT_LOG2_MAX - 8);
    end else begin
      frac_increment = (wide + PHASE_W'(4)) >>> (FFT_LOG2_2K - 8);
    end
  end

  // Discriminators scaled by the guard-dependent gains, one stage
  always_ff @(posedge i_clk) begin
    logic [GAIN_W-1:0] slope_gain;
    slope_gain = (mode_r == MODE_8K) ? SLOPE_GAIN_8K[guard_r] : SLOPE_GAIN_2K[guard_r];
    cfo_product_r <= PRODUCT_W'(cpe_angle) * PRODUCT_W'(signed'({1'b0, CFO_GAIN[guard_r]}));
    slope_product_r <= PRODUCT_W'(slope_angle) * PRODUCT_W'(signed'({1'b0, slope_gain}));
  end

  // Ramp steps, free running. The periods and the trusted slope are fixed from the
  // hand-off, so the prediction settles during the reduction, and the two steps are
  // ready two cycles after the slope angle, in P_DECIDE. Products are kept modulo
  // 2^PREDICT_W, which is all that the wrapping ramp needs.
  always_ff @(posedge i_clk) begin
    logic [INV_D_W-1:0] inv_d;
    logic signed [TRUST_W+TAG_W:0] trust_product;
    inv_d = (mode_r == MODE_8K) ? INV_D_8K : INV_D_2K;
    trust_product = (TRUST_W + TAG_W + 1)'(trust_r) * (TRUST_W + TAG_W + 1)'(signed'({1'b0, periods_r}));
    predict_r <= PREDICT_W'((trust_product + (TRUST_W + TAG_W + 1)'(1 << (TRUST_SHIFT - 1))) >>> TRUST_SHIFT);
    predict_scaled_r <= predict_r * PREDICT_W'(inv_d);
    residual_scaled_r <= (ANGLE_W + INV_D_W + 1)'(slope_residual) *
        (ANGLE_W + INV_D_W + 1)'(signed'({1'b0, inv_d}));
    ramp_step_r <= RAMP_W'((predict_scaled_r + PREDICT_W'(residual_scaled_r) +
                            PREDICT_W'(1 << (RAMP_SHIFT - 1))) >> RAMP_SHIFT);
    ramp_predict_r <= RAMP_W'((predict_scaled_r + PREDICT_W'(1 << (RAMP_SHIFT - 1))) >> RAMP_SHIFT);
  end

  // Unwrapped around the prediction, the slope angle is predict + residual
  assign slope_residual = slope_angle - ANGLE_W'(predict_r);

  always_comb begin
    logic signed [PRODUCT_W-1:0] rounded;
    rounded   = (slope_product_r + SLOPE_HALF) >>> SLOPE_SHIFT;
    first_sfo = SFO_W'(rounded);
  end

  // Continual-pilot agreement over the included branches, free running. The
  // metrics are held from the hand-off to the ack and the branch pick settles
  // long before the measurement is done, so the result is valid in P_DECIDE.
  assign slope_branches = (|branch_ok) ? branch_ok : '1;

  always_ff @(posedge i_clk) begin
    logic [QP_SUM_W-1:0] quality_acc;
    logic [QP_SUM_W-1:0] power_acc;
    quality_acc = '0;
    power_acc   = '0;
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      if (slope_branches[b]) begin
        quality_acc = quality_acc + QP_SUM_W'(i_pilot_quality[b]);
        power_acc   = power_acc + QP_SUM_W'(i_pilot_power[b]);
      end
    end
    quality_sum_r <= quality_acc;
    power_sum_r <= power_acc;
    quality_scaled_r <= QP_SCALED_W'(quality_sum_r) << SLOPE_QUALITY_SHIFT;
    power_scaled_r <= QP_SCALED_W'(power_sum_r) * QP_SCALED_W'(SLOPE_QUALITY_NUM);
    slope_coherent_r <= quality_scaled_r > power_scaled_r;
  end

  // A delay step turns the pilots by many turns across the band, so their sums
  // lose their agreement and the slope angle lands anywhere on the turn. Such a
  // symbol, or one whose slope reads a rate no tracked offset can have, moves
  // neither the ramp nor the loop.
  assign slope_in_range = (slope_product_r >= SLOPE_RATE_LOW) && (slope_product_r < SLOPE_RATE_HIGH);
  assign slope_usable = slope_coherent_r && slope_in_range;

  // The slope of a symbol after dropped windows spans the whole gap, so the ramp
  // scales the rate limit by the periods since the last kept symbol, up to 8
  assign slope_rate_turns = RATE_TURNS_W'(slope_product_r >>> SLOPE_RATE_LOG2);
  assign gap_periods = (periods_r > TAG_W'(PERIODS_LIMIT)) ? 5'(PERIODS_LIMIT) : 5'(periods_r);
  assign ramp_in_range = (slope_rate_turns >= RATE_TURNS_W'(-gap_periods)) &&
      (slope_rate_turns < RATE_TURNS_W'(gap_periods));
  assign ramp_usable = slope_coherent_r && ramp_in_range;

  always_comb begin
    acq_nxt = acq_r;
    mode_nxt = mode_r;
    guard_nxt = guard_r;
    mode_valid_nxt = mode_valid_r;
    det_low_seen_nxt = det_low_seen_r || !i_det_valid;
    restart_nxt = 1'b0;
    flush_nxt = 1'b0;
    arm_nxt = 1'b0;
    wseq_nxt = wseq_r + (win_start ? TAG_ONE : '0);
    tag_adj_nxt = tag_adj_r;
    phase_off_nxt = phase_off_r;
    epoch_nxt = epoch_r;
    clean_from_nxt = clean_from_r;
    last_raw_nxt = last_raw_r;
    have_raw_nxt = have_raw_r;
    last_tag_nxt = last_tag_r;
    have_last_nxt = have_last_r;
    clean_run_nxt = clean_run_r;
    meas_count_nxt = meas_count_r;
    lock_nxt = lock_r;
    good_run_nxt = good_run_r;
    bad_run_nxt = bad_run_r;
    lock_loss_nxt = 1'b0;
    slip_nxt = 1'b0;
    proc_nxt = proc_r;
    desc_in_nxt = desc_in_r;
    meas_start_nxt = 1'b0;
    tag_c_nxt = tag_c_r;
    clean_nxt = clean_r;
    slip_found_nxt = slip_found_r;
    phase_doubt_nxt = phase_doubt_r;
    sym_phase_nxt = sym_phase_r;
    sym_epoch_nxt = sym_epoch_r;
    keep_nxt = keep_r;
    cpe_acc_nxt = cpe_acc_r;
    ramp_acc_nxt = ramp_acc_r;
    ramp_alt_nxt = ramp_alt_r;
    ramp_pending_nxt = ramp_pending_r;
    ramp_before_nxt = ramp_before_r;
    ramp_base = (ramp_pending_r && ramp_usable) ? ramp_acc_r : ramp_alt_r;
    periods_nxt = periods_r;
    trust_nxt = trust_r;
    trust_count_nxt = trust_count_r;
    slope_held_angle_nxt = slope_held_angle_r;
    meas_ack_nxt = 1'b0;
    meas_keep_nxt = meas_keep_r;
    meas_desc_nxt = meas_desc_r;
    cfo_update_nxt = 1'b0;
    sfo_update_nxt = 1'b0;
    cfo_error_nxt = cfo_error_r;
    sfo_error_nxt = sfo_error_r;
    cfo_load_nxt = 1'b0;
    sfo_load_nxt = 1'b0;
    cfo_load_value_nxt = cfo_load_value_r;
    sfo_load_value_nxt = sfo_load_value_r;
    tps_update_nxt = 1'b0;
    tps_metric_nxt = tps_metric_r;
    tps_gap_nxt = tps_gap_r;
    tps_advance_nxt = tps_advance_r;
    tps_lose_nxt = 1'b0;
    slope_before_nxt = slope_before_r;
    slope_held_nxt = slope_held_r;
    slope_held_error_nxt = slope_held_error_r;

    // Acquisition up to the first window
    case (acq_r)
      ACQ_COLD: begin
        if (i_run) begin
          acq_nxt = ACQ_DETECT;
          restart_nxt = 1'b1;
          det_low_seen_nxt = 1'b0;
        end
      end
      ACQ_DETECT: begin
        if (det_low_seen_r && i_det_valid) begin
          acq_nxt = ACQ_ALIGN;
          mode_nxt = i_det_mode;
          guard_nxt = i_det_guard;
          mode_valid_nxt = 1'b1;
          cfo_load_nxt = 1'b1;
          cfo_load_value_nxt = frac_increment;
          arm_nxt = 1'b1;
          meas_count_nxt = '0;
          clean_run_nxt = '0;
          have_raw_nxt = 1'b0;
          have_last_nxt = 1'b0;
          clean_from_nxt = wseq_r;
        end
      end
      ACQ_ALIGN: begin
        if (win_armed) begin
          acq_nxt = ACQ_ICFO;
        end
      end
      ACQ_ICFO, ACQ_PHASE, ACQ_SFO, ACQ_TRACK: ;
      default: ;
    endcase

    // Measurement processing
    case (proc_r)
      P_IDLE: begin
        if (i_meas_valid) begin
          desc_in_nxt = i_meas_desc;
          periods_nxt = i_meas_desc.tag - last_raw_r;
          meas_start_nxt = 1'b1;
          proc_nxt = P_REDUCE;
        end
      end
      P_REDUCE: begin
        if (meas_done) begin
          tag_c_nxt = raw_tag + tag_adj_r;
          clean_nxt = !clean_age[TAG_W-1];
          clean_run_nxt = clean_run_new;
          meas_count_nxt = meas_count_new;
          last_raw_nxt = raw_tag;
          have_raw_nxt = 1'b1;
          proc_nxt = P_TAG;
        end
      end
      P_TAG: begin
        // A pilot-phase mismatch in tracking is a slip and moves the tag forward.
        // A symbol that no branch passes is not judged, because silence ties
        // every phase energy at phase 0. A mismatch whose phase does not win by
        // the margin is no slip but a bad symbol, as it is mostly noise.
        slip_found_nxt  = (acq_r == ACQ_TRACK) && good && (slip_steps != 2'd0) && phase_clear;
        phase_doubt_nxt = (acq_r == ACQ_TRACK) && good && (slip_steps != 2'd0) && !phase_clear;
        if (slip_found_nxt) begin
          tag_c_nxt   = tag_c_r + TAG_W'(slip_steps);
          tag_adj_nxt = tag_adj_r + TAG_W'(slip_steps);
        end
        proc_nxt = P_DECIDE;
      end
      P_DECIDE: begin
        sym_phase_nxt = expected_phase;
        sym_epoch_nxt = new_epoch ? epoch_r + 1'b1 : epoch_r;
        keep_nxt = 1'b0;
        proc_nxt = P_TPS;

        case (acq_r)
          ACQ_ICFO: begin
            if (clean_run_r >= 4'd2) begin
              if (integer_offset != '0) begin
                cfo_load_nxt = 1'b1;
                cfo_load_value_nxt = o_cfo + integer_increment;
                clean_from_nxt = wseq_r;
                acq_nxt = ACQ_PHASE;
              end else if (!phase_refused) begin
                phase_off_nxt = phase_best - tag_c_r[1:0];
                acq_nxt = ACQ_SFO;
              end else begin
                acq_nxt = ACQ_PHASE;
              end
            end
          end
          ACQ_PHASE: begin
            if (clean_r && !phase_refused) begin
              phase_off_nxt = phase_best - tag_c_r[1:0];
              acq_nxt = ACQ_SFO;
            end
          end
          ACQ_SFO: begin
            if ((clean_run_r >= 4'd2) && (meas_count_r >= i_meas_symbols)) begin
              sfo_load_nxt = 1'b1;
              sfo_load_value_nxt = o_sfo + first_sfo;
              trust_nxt = '0;
              trust_count_nxt = '0;
              clean_from_nxt = wseq_r;
              have_last_nxt = 1'b0;
              good_run_nxt = '0;
              bad_run_nxt = '0;
              acq_nxt = ACQ_TRACK;
            end
          end
          ACQ_TRACK: begin
            keep_nxt = 1'b1;
            last_tag_nxt = tag_c_r;
            have_last_nxt = 1'b1;
            if (new_epoch) begin
              epoch_nxt = epoch_r + 1'b1;
            end
            slip_nxt = slip_found_r;

            // Common phase of the epoch, removed by the extraction that follows the ack.
            // The angles of a symbol after a drop span the gap, so they are added too.
            if (new_epoch) begin
              cpe_acc_nxt = '0;
            end else if (clean_r) begin
              cpe_acc_nxt = cpe_acc_r + cpe_angle;
            end

            // The ramp takes a slope for good only once the next kept symbol's slope is
            // usable too, and the predicted step in its place otherwise. A delay step
            // mixes two symbols, and one of them can pass both tests with its angle off.
            // The extraction still gets this symbol's own slope at once where it and
            // the one before are usable. A symbol that is not clean spans a load, so
            // its slope says nothing against the next one.
            if (new_epoch) begin
              ramp_acc_nxt = '0;
              ramp_alt_nxt = '0;
              ramp_pending_nxt = 1'b0;
            end else if (!clean_r) begin
              ramp_acc_nxt = ramp_base;
              ramp_alt_nxt = ramp_base;
              ramp_pending_nxt = 1'b0;
            end else begin
              ramp_alt_nxt = ramp_base + ramp_predict_r;
              ramp_pending_nxt = ramp_usable && ramp_before_r;
              ramp_acc_nxt = ramp_pending_nxt ? ramp_base + ramp_step_r : ramp_alt_nxt;
            end
            ramp_before_nxt = ramp_usable || !clean_r;

            // Loops run on clean symbols with a differential reference
            if (clean_r && !gap) begin
              cfo_update_nxt = 1'b1;
              cfo_error_nxt  = ERR_W'(cfo_product_r);
            end

            // The sampling loop takes a slope one symbol late, and only when the
            // kept symbols before and after it have usable slopes too. A step
            // inside a window mixes both timings into two symbols, and either of
            // them can still look coherent while its angle is already off.
            // Its angle also moves the trusted slope by an eighth of the difference.
            if (slope_held_r && slope_usable) begin
              sfo_update_nxt = 1'b1;
              sfo_error_nxt  = slope_held_error_r;
              trust_count_nxt = trust_trained ? trust_count_r : trust_count_r + 1'b1;
              trust_nxt = trust_r + ((TRUST_W'(slope_held_angle_r) <<< TRUST_SHIFT) - trust_r +
                                     TRUST_W'(1 << (TRUST_SHIFT - 1)) >>> TRUST_SHIFT);
            end
            slope_held_nxt = clean_r && !gap && slope_usable && slope_before_r;
            slope_held_error_nxt = ERR_W'(slope_product_r);
            slope_held_angle_nxt = slope_angle;
            slope_before_nxt = slope_usable;

            tps_update_nxt = 1'b1;
            tps_metric_nxt = tps_sum;
            tps_gap_nxt = gap;
            tps_lose_nxt = slip_found_r;
            tps_advance_nxt = (!have_last_r || (tag_step > TAG_ADVANCE_MAX)) ? 7'd127 : 7'(tag_step);

            // Lock from pilot quality
            if (good && !phase_doubt_r) begin
              bad_run_nxt  = '0;
              good_run_nxt = (good_run_r == COUNT_MAX) ? COUNT_MAX : good_run_r + 1'b1;
              if (good_run_nxt >= i_lock_symbols) begin
                lock_nxt = 1'b1;
              end
            end else begin
              // A refused phase holds the good run. Behind a notch at N/12 about one
              // symbol in four is refused, and lock would wait for a lucky run.
              // Refusals still count up the bad run towards a lock loss.
              if (!(good && phase_refused)) begin
                good_run_nxt = '0;
              end
              bad_run_nxt = (bad_run_r == COUNT_MAX) ? COUNT_MAX : bad_run_r + 1'b1;
              if (bad_run_nxt >= i_loss_symbols) begin
                lock_loss_nxt = lock_r;
                restart_nxt = 1'b1;
                keep_nxt = 1'b0;
                tps_update_nxt = 1'b0;
                cfo_update_nxt = 1'b0;
                sfo_update_nxt = 1'b0;
              end
            end
          end
          ACQ_COLD, ACQ_DETECT, ACQ_ALIGN: ;
          default: ;
        endcase

        // Acquisition that does not reach tracking starts over
        if ((acq_r != ACQ_TRACK) && (meas_count_r >= ACQ_LIMIT)) begin
          restart_nxt  = 1'b1;
          cfo_load_nxt = 1'b0;
          sfo_load_nxt = 1'b0;
        end
      end
      P_TPS:   proc_nxt = P_ACK;
      P_ACK: begin
        meas_ack_nxt = 1'b1;
        meas_keep_nxt = keep_r;
        meas_desc_nxt = desc_in_r;
        meas_desc_nxt.tag = tag_c_r;
        meas_desc_nxt.epoch = sym_epoch_r;
        meas_desc_nxt.pilot_phase = sym_phase_r;
        meas_desc_nxt.frame_sync = frame_sync;
        meas_desc_nxt.sym_in_frame = sym_in_frame;
        meas_desc_nxt.frame_cnt = frame_cnt;
        proc_nxt = P_IDLE;
      end
      default: proc_nxt = P_IDLE;
    endcase

    // Restart of acquisition after lock loss or a failed acquisition
    if (restart_nxt && (acq_r != ACQ_COLD)) begin
      acq_nxt = ACQ_DETECT;
      flush_nxt = 1'b1;
      det_low_seen_nxt = 1'b0;
      lock_nxt = 1'b0;
      mode_valid_nxt = 1'b0;
      have_last_nxt = 1'b0;
      have_raw_nxt = 1'b0;
      epoch_nxt = epoch_r + 1'b1;
      slope_before_nxt = 1'b0;
      slope_held_nxt = 1'b0;
      ramp_pending_nxt = 1'b0;
      ramp_before_nxt = 1'b0;
      trust_nxt = '0;
      trust_count_nxt = '0;
    end

    // Stopped receiver
    if (!i_run) begin
      acq_nxt = ACQ_COLD;
      lock_nxt = 1'b0;
      mode_valid_nxt = 1'b0;
      proc_nxt = P_IDLE;
      have_last_nxt = 1'b0;
      have_raw_nxt = 1'b0;
      slope_before_nxt = 1'b0;
      slope_held_nxt = 1'b0;
      ramp_pending_nxt = 1'b0;
      ramp_before_nxt = 1'b0;
      trust_nxt = '0;
      trust_count_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acq_r <= ACQ_COLD;
      mode_r <= MODE_2K;
      guard_r <= GUARD_1_32;
      mode_valid_r <= 1'b0;
      det_low_seen_r <= 1'b0;
      restart_r <= 1'b0;
      flush_r <= 1'b0;
      arm_r <= 1'b0;
      wseq_r <= '0;
      tag_adj_r <= '0;
      phase_off_r <= '0;
      epoch_r <= '0;
      clean_from_r <= '0;
      last_raw_r <= '0;
      have_raw_r <= 1'b0;
      last_tag_r <= '0;
      have_last_r <= 1'b0;
      clean_run_r <= '0;
      meas_count_r <= '0;
      lock_r <= 1'b0;
      good_run_r <= '0;
      bad_run_r <= '0;
      lock_loss_r <= 1'b0;
      slip_r <= 1'b0;
      proc_r <= P_IDLE;
      meas_start_r <= 1'b0;
      tag_c_r <= '0;
      clean_r <= 1'b0;
      slip_found_r <= 1'b0;
      phase_doubt_r <= 1'b0;
      sym_phase_r <= '0;
      sym_epoch_r <= '0;
      keep_r <= 1'b0;
      cpe_acc_r <= '0;
      ramp_acc_r <= '0;
      ramp_alt_r <= '0;
      ramp_pending_r <= 1'b0;
      ramp_before_r <= 1'b0;
      trust_r <= '0;
      trust_count_r <= '0;
      meas_ack_r <= 1'b0;
      meas_keep_r <= 1'b0;
      cfo_update_r <= 1'b0;
      sfo_update_r <= 1'b0;
      cfo_load_r <= 1'b0;
      sfo_load_r <= 1'b0;
      tps_update_r <= 1'b0;
      tps_lose_r <= 1'b0;
      slope_before_r <= 1'b0;
      slope_held_r <= 1'b0;
    end else begin
      acq_r <= acq_nxt;
      mode_r <= mode_nxt;
      guard_r <= guard_nxt;
      mode_valid_r <= mode_valid_nxt;
      det_low_seen_r <= det_low_seen_nxt;
      restart_r <= restart_nxt;
      flush_r <= flush_nxt;
      arm_r <= arm_nxt;
      wseq_r <= wseq_nxt;
      tag_adj_r <= tag_adj_nxt;
      phase_off_r <= phase_off_nxt;
      epoch_r <= epoch_nxt;
      clean_from_r <= clean_from_nxt;
      last_raw_r <= last_raw_nxt;
      have_raw_r <= have_raw_nxt;
      last_tag_r <= last_tag_nxt;
      have_last_r <= have_last_nxt;
      clean_run_r <= clean_run_nxt;
      meas_count_r <= meas_count_nxt;
      lock_r <= lock_nxt;
      good_run_r <= good_run_nxt;
      bad_run_r <= bad_run_nxt;
      lock_loss_r <= lock_loss_nxt;
      slip_r <= slip_nxt;
      proc_r <= proc_nxt;
      meas_start_r <= meas_start_nxt;
      tag_c_r <= tag_c_nxt;
      clean_r <= clean_nxt;
      slip_found_r <= slip_found_nxt;
      phase_doubt_r <= phase_doubt_nxt;
      sym_phase_r <= sym_phase_nxt;
      sym_epoch_r <= sym_epoch_nxt;
      keep_r <= keep_nxt;
      cpe_acc_r <= cpe_acc_nxt;
      ramp_acc_r <= ramp_acc_nxt;
      ramp_alt_r <= ramp_alt_nxt;
      ramp_pending_r <= ramp_pending_nxt;
      ramp_before_r <= ramp_before_nxt;
      trust_r <= trust_nxt;
      trust_count_r <= trust_count_nxt;
      meas_ack_r <= meas_ack_nxt;
      meas_keep_r <= meas_keep_nxt;
      cfo_update_r <= cfo_update_nxt;
      sfo_update_r <= sfo_update_nxt;
      cfo_load_r <= cfo_load_nxt;
      sfo_load_r <= sfo_load_nxt;
      tps_update_r <= tps_update_nxt;
      tps_lose_r <= tps_lose_nxt;
      slope_before_r <= slope_before_nxt;
      slope_held_r <= slope_held_nxt;
    end
  end

  // Datapath registers qualified by the state above
  always_ff @(posedge i_clk) begin
    desc_in_r <= desc_in_nxt;
    meas_desc_r <= meas_desc_nxt;
    cfo_error_r <= cfo_error_nxt;
    sfo_error_r <= sfo_error_nxt;
    cfo_load_value_r <= cfo_load_value_nxt;
    sfo_load_value_r <= sfo_load_value_nxt;
    tps_metric_r <= tps_metric_nxt;
    tps_gap_r <= tps_gap_nxt;
    tps_advance_r <= tps_advance_nxt;
    slope_held_error_r <= slope_held_error_nxt;
    slope_held_angle_r <= slope_held_angle_nxt;
    periods_r <= periods_nxt;
  end

  assign cfo_load = cfo_load_r;
  assign sfo_load = sfo_load_r;
  assign cfo_load_value = cfo_load_value_r;
  assign sfo_load_value = sfo_load_value_r;

  vb_loops_meas #(
      .NUM_BRANCHES(NUM_BRANCHES)
  ) u_meas (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (meas_start_r),
      .i_clear         (flush_r || !i_run),
      .i_phase_energy  (i_phase_energy),
      .i_coherent      (i_coherent),
      .i_cfo_metric    (i_cfo_metric),
      .i_cpe_corr      (i_cpe_corr),
      .i_slope_corr    (i_slope_corr),
      .i_tps_metric    (i_tps_metric),
      .i_pilot_quality (i_pilot_quality),
      .i_pilot_power   (i_pilot_power),
      .i_pilot_votes   (i_pilot_votes),
      .i_pilot_count   (i_pilot_count),
      .i_lock_thresh   (i_lock_thresh),
      .i_lock_vote     (i_lock_vote),
      .i_cfo_range     (i_cfo_range),
      .i_expected_phase(meas_expected_phase),
      .i_tracking      (acq_r == ACQ_TRACK),
      .o_done          (meas_done),
      .o_branch_ok     (branch_ok),
      .o_good          (good),
      .o_phase_best    (phase_best),
      .o_phase_clear   (phase_clear),
      .o_phase_refused (phase_refused),
      .o_integer_offset(integer_offset),
      .o_cpe_angle     (cpe_angle),
      .o_slope_angle   (slope_angle),
      .o_tps_sum       (tps_sum)
  );

  vb_loops_pi #(
      .ERR_W(ERR_W),
      .OUT_W(PHASE_W)
  ) u_cfo_loop (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (loops_clear),
      .i_load      (cfo_load),
      .i_load_value(cfo_load_value),
      .i_update    (cfo_update_r),
      .i_error     (cfo_error_r),
      .i_base_shift(cfo_base_shift),
      .i_kp_shift  (i_cfo_kp_shift),
      .i_ki_shift  (i_cfo_ki_shift),
      .o_value     (o_cfo)
  );

  // Integral gear of the sampling loop. The acquisition load is taken at the
  // full offset, where the slope metric reads several percent off, so update
  // k after it integrates with a shift of floor(log2 k) until that reaches
  // KI_SHIFT. The first update goes in whole and later ones average the
  // measurement noise instead of keeping one symbol's noise for good.
  always_comb begin
    sfo_gear_nxt = sfo_gear_r;
    sfo_left_nxt = sfo_left_r;
    if (loops_clear || sfo_load) begin
      sfo_gear_nxt = '0;
      sfo_left_nxt = '0;
    end else if (sfo_update_r && (sfo_gear_r != GEAR_MAX)) begin
      if (sfo_left_r == '0) begin
        sfo_gear_nxt = sfo_gear_r + 1'b1;
        sfo_left_nxt = (GEAR_LEFT_W'(1) << sfo_gear_nxt) - 1'b1;
      end else begin
        sfo_left_nxt = sfo_left_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sfo_gear_r <= '0;
      sfo_left_r <= '0;
      sfo_ki_r   <= '0;
    end else begin
      sfo_gear_r <= sfo_gear_nxt;
      sfo_left_r <= sfo_left_nxt;
      sfo_ki_r   <= (sfo_gear_r < i_sfo_ki_shift) ? sfo_gear_r : i_sfo_ki_shift;
    end
  end

  vb_loops_pi #(
      .ERR_W(ERR_W),
      .OUT_W(SFO_W)
  ) u_sfo_loop (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (loops_clear),
      .i_load      (sfo_load),
      .i_load_value(sfo_load_value),
      .i_update    (sfo_update_r),
      .i_error     (sfo_error_r),
      .i_base_shift(4'(SLOPE_SHIFT)),
      .i_kp_shift  (i_sfo_kp_shift),
      .i_ki_shift  (sfo_ki_r),
      .o_value     (o_sfo)
  );

  vb_loops_window u_window (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_arm          (arm_r),
      .i_disarm       (loops_clear),
      .i_valid        (i_valid),
      .i_sym_start    (i_sym_start),
      .i_mode         (mode_r),
      .i_guard        (guard_r),
      .i_backoff      (i_backoff),
      .i_margin       (i_margin),
      .i_taps_on      (i_taps_on),
      .i_list_new     (list_new),
      .i_list_mode    (list_mode),
      .i_list_offset  (list_offset),
      .i_list_earliest(list_target),
      .o_armed        (win_armed),
      .o_win_start    (win_start),
      .o_win_offset   (win_offset),
      .o_start_valid  (start_valid),
      .o_start_offset (start_offset)
  );

  vb_loops_place #(
      .NUM_BRANCHES(NUM_BRANCHES)
  ) u_place (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (loops_clear),
      .i_taps_on      (i_taps_on),
      .i_taps_next    (i_taps_next),
      .i_backoff      (i_backoff),
      .i_start_valid  (start_valid),
      .i_start_offset (start_offset),
      .i_mode         (mode_r),
      .i_guard        (guard_r),
      .i_search_start (i_search_start),
      .i_search_grid  (i_search_grid),
      .i_search_done  (i_search_done),
      .i_search_desc  (i_search_desc),
      .i_search_tau_c (i_search_tau_c),
      .i_commit       (i_commit),
      .i_commit_delay (i_commit_delay),
      .o_alias_pending(o_alias_pending),
      .o_alias_armed  (o_alias_armed),
      .o_alias_from   (o_alias_from),
      .i_alias_done   (i_alias_done),
      .i_alias_wins   (i_alias_wins),
      .i_branch_ok    (branch_ok),
      .i_keep         (meas_ack_r && meas_keep_r),
      .i_keep_offset  (meas_desc_r.win_offset),
      .i_keep_tag     (meas_desc_r.tag),
      .i_keep_ramp    (ramp_acc_r),
      .o_list_new     (list_new),
      .o_list_valid   (list_valid),
      .o_list_tag     (list_tag),
      .o_list_epoch   (list_epoch),
      .o_list_mode    (list_mode),
      .o_list_offset  (list_offset),
      .o_list_earliest(list_earliest),
      .o_list_latest  (list_latest),
      .o_list_count   (list_count),
      .o_list_target  (list_target),
      .o_tau_c        (o_tau_c),
      .o_tau_c_1d     (o_tau_c_1d)
  );

  vb_loops_tps u_tps (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_restart     (loops_clear),
      .i_update      (tps_update_r),
      .i_metric      (tps_metric_r),
      .i_gap         (tps_gap_r),
      .i_advance     (tps_advance_r),
      .i_lose_sync   (tps_lose_r),
      .i_sync_word   (i_tps_sync),
      .o_frame_sync  (frame_sync),
      .o_sym_in_frame(sym_in_frame),
      .o_frame_cnt   (frame_cnt),
      .o_frame_valid (o_tps_frame_valid),
      .o_bits        (o_tps_bits),
      .o_mask        (o_tps_mask)
  );

  // Window descriptor as issued; the measurement ack gives the final one
  always_comb begin
    o_win_desc = '0;
    o_win_desc.tag = wseq_r;
    o_win_desc.epoch = epoch_r;
    o_win_desc.pilot_phase = wseq_r[1:0] + tag_adj_r[1:0] + phase_off_r;
    o_win_desc.win_offset = win_offset;
    o_win_desc.mode = mode_r;
    o_win_desc.guard = guard_r;
  end

  assign o_win_start = win_start;
  assign o_gisync_restart = restart_r;
  assign o_meas_ack = meas_ack_r;
  assign o_cpe = cpe_acc_r;
  assign o_ramp = ramp_acc_r;
  assign o_meas_keep = meas_keep_r;
  assign o_meas_desc = meas_desc_r;
  assign o_flush = flush_r;
  assign o_lock = lock_r;
  assign o_mode = mode_r;
  assign o_guard = guard_r;
  assign o_mode_valid = mode_valid_r;
  assign o_frame_sync = frame_sync;
  assign o_acq_state = acq_r;
  assign o_branch_ok = branch_ok;
  assign o_win_offset = win_offset;
  assign o_lock_loss = lock_loss_r;
  assign o_slip = slip_r;

  // Checks
`ifndef SYNTHESIS
  ap_ack_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_meas_valid |-> (proc_r == P_IDLE))
  else $error("vb_loops: measurement handed over while the previous one is processed");

  ap_keep_in_tracking :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_meas_ack && o_meas_keep |-> $past(
      acq_r, 3
  ) == ACQ_TRACK)
  else $error("vb_loops: symbol kept outside tracking");

  ap_lock_in_tracking :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lock |-> (acq_r == ACQ_TRACK))
  else $error("vb_loops: lock outside tracking");

  ap_restart_to_detect :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   restart_nxt && (acq_r != ACQ_COLD) && i_run |=> (acq_r == ACQ_DETECT) &&
                   !lock_r && !mode_valid_r && flush_r && (epoch_r == $past(
      epoch_r
  ) + 1'b1))
  else $error("vb_loops: restart without detection, lock cleared and the next epoch");

  ap_clear_gear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   loops_clear |=> (sfo_gear_r == '0) && (sfo_left_r == '0))
  else $error("vb_loops: sampling-loop gear left by a restart");

  ap_slope_update_usable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   sfo_update_nxt |-> slope_held_r && slope_usable && (proc_r == P_DECIDE))
  else $error("vb_loops: sampling-loop update without two usable slopes");

  ap_slope_held_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   loops_clear |-> !slope_held_r && !slope_before_r && !ramp_pending_r && !ramp_before_r &&
                   (trust_r == '0) && (trust_count_r == '0))
  else $error("vb_loops: slope held across a restart or stop");

  ap_gear_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (sfo_gear_r != GEAR_MAX) |-> (32'(sfo_left_r) < (32'(1) << sfo_gear_r)))
  else $error("vb_loops: sampling-loop gear counter beyond its gear");
`endif

endmodule
