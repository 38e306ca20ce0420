// Loops against scripted pilot metrics and a model of the documented arithmetic
module tb_loops;

  import vb_pkg::*;
  import vb_loops_pkg::*;

  localparam int NB = 2;
  localparam int WATCHDOG_CYCLES = 10_000_000;
  localparam int PERIOD_MAX = 8192 + 8192 / 4;
  localparam int SAMPLE_SPACING = 2;
  localparam int BACKOFF = 16;
  localparam int LOCK_THRESH = 2500;
  localparam int LOCK_VOTE = 7;
  localparam int LOSS_SYMBOLS = 8;
  localparam int LOCK_SYMBOLS = 4;
  localparam int CFO_KP = 2;
  localparam int CFO_KI = 4;
  localparam int SFO_KP = 3;
  localparam int SFO_KI = 6;
  localparam logic [15:0] SYNC_WORD = 16'h35EE;
  // Discriminator gains in 2K for guards 1/32 to 1/4, 256 N / (N + G)
  // and 2^22 N / ((N + G) 763), rounded
  localparam longint CFO_GAINS[4] = '{248, 241, 228, 205};
  localparam longint SLOPE_GAINS_2K[4] = '{5331, 5174, 4886, 4398};
  localparam longint SLOPE_GAINS_8K[4] = '{1180, 1145, 1082, 973};
  localparam int CFO_MAX = (1 << (PHASE_W - 1)) - 1;
  localparam longint SFO_MAX = (longint'(1) << (SFO_W - 1)) - 1;
  // Fraction bits of the loop integrators below the output LSB
  localparam int INTEG_FRAC = 16;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = !clk;

  logic run;
  logic valid;
  logic det_valid;
  fft_mode_e det_mode;
  guard_e det_guard;
  logic sym_start;
  logic signed [ANGLE_W-1:0] frac_cfo;
  logic gisync_restart;
  logic win_start;
  sym_desc_t win_desc;
  logic meas_valid;
  sym_desc_t meas_desc;
  logic meas_ack;
  logic meas_keep;
  sym_desc_t ack_desc;
  logic flush;
  logic [NB-1:0][SP_PHASES-1:0][METRIC_W-1:0] phase_energy;
  coherent_t [NB-1:0][SP_PHASES-1:0] coherent;
  logic [NB-1:0][CFO_OFFSETS-1:0][METRIC_W-1:0] cfo_metric;
  corr_t [NB-1:0] cpe_corr;
  corr_t [NB-1:0] slope_corr;
  logic [NB-1:0][METRIC_W-1:0] tps_metric;
  logic [NB-1:0][METRIC_W-1:0] quality;
  logic [NB-1:0][METRIC_W-1:0] power;
  logic [NB-1:0][CP_COUNT_W-1:0] votes;
  logic [3:0] lock_vote = 4'(LOCK_VOTE);

  // The vote draws use a generator of their own, so that the rest of the
  // script sees the same random sequence as without them
  int vote_seed = 7;
  bit vote_off_wanted;
  logic [NB-1:0][CP_COUNT_W-1:0] pilots;
  logic signed [PHASE_W-1:0] cfo;
  logic [ANGLE_W-1:0] cpe;
  logic [RAMP_W-1:0] ramp;
  logic signed [SFO_W-1:0] sfo;
  logic signed [13:0] tau_c;
  logic lock;
  fft_mode_e mode;
  guard_e guard;
  logic mode_valid;
  logic frame_sync;
  acq_state_e acq_state;
  logic [NB-1:0] branch_ok;
  logic [FFT_LOG2_MAX-1:0] win_offset;
  logic lock_loss;
  logic [7:0] meas_symbols;
  logic slip;
  logic tps_frame_valid;
  logic [TPS_BITS-1:0] tps_bits;
  logic [TPS_BITS-1:0] tps_mask;

  vb_loops #(
      .NUM_BRANCHES(NB)
  ) dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_run            (run),
      .i_valid          (valid),
      .i_det_valid      (det_valid),
      .i_det_mode       (det_mode),
      .i_det_guard      (det_guard),
      .i_sym_start      (sym_start),
      .i_frac_cfo       (frac_cfo),
      .o_gisync_restart (gisync_restart),
      .o_win_start      (win_start),
      .o_win_desc       (win_desc),
      .i_meas_valid     (meas_valid),
      .i_meas_desc      (meas_desc),
      .o_meas_ack       (meas_ack),
      .o_meas_keep      (meas_keep),
      .o_meas_desc      (ack_desc),
      .o_flush          (flush),
      .i_phase_energy   (phase_energy),
      .i_coherent       (coherent),
      .i_cfo_metric     (cfo_metric),
      .i_cpe_corr       (cpe_corr),
      .i_slope_corr     (slope_corr),
      .i_tps_metric     (tps_metric),
      .i_pilot_quality  (quality),
      .i_pilot_power    (power),
      .i_pilot_votes    (votes),
      .i_pilot_count    (pilots),
      .i_cfo_range      (4'd8),
      .i_meas_symbols   (meas_symbols),
      .i_lock_thresh    (16'(LOCK_THRESH)),
      .i_lock_vote      (lock_vote),
      .i_lock_symbols   (8'(LOCK_SYMBOLS)),
      .i_loss_symbols   (8'(LOSS_SYMBOLS)),
      .i_cfo_kp_shift   (5'(CFO_KP)),
      .i_cfo_ki_shift   (5'(CFO_KI)),
      .i_sfo_kp_shift   (5'(SFO_KP)),
      .i_sfo_ki_shift   (5'(SFO_KI)),
      .i_backoff        (12'(BACKOFF)),
      .i_margin         (12'(BACKOFF)),
      .i_taps_on        (1'b0),
      .i_taps_next      (1'b0),
      .i_search_start   ('0),
      .i_search_grid    (1'b0),
      .i_search_done    ('0),
      .i_search_desc    ('0),
      .i_search_tau_c   ('0),
      .i_commit         ('0),
      .i_commit_delay   ('0),
      .o_alias_pending  (),
      .o_alias_armed    (),
      .o_alias_from     (),
      .i_alias_done     (1'b0),
      .i_alias_wins     (1'b0),
      .i_tps_sync       (SYNC_WORD),
      .o_cfo            (cfo),
      .o_cpe            (cpe),
      .o_ramp           (ramp),
      .o_sfo            (sfo),
      .o_tau_c          (tau_c),
      .o_lock           (lock),
      .o_mode           (mode),
      .o_guard          (guard),
      .o_mode_valid     (mode_valid),
      .o_frame_sync     (frame_sync),
      .o_acq_state      (acq_state),
      .o_branch_ok      (branch_ok),
      .o_win_offset     (win_offset),
      .o_lock_loss      (lock_loss),
      .o_slip           (slip),
      .o_tps_frame_valid(tps_frame_valid),
      .o_tps_bits       (tps_bits),
      .o_tps_mask       (tps_mask)
  );

  // Reference arithmetic from the loops chapter
  class loops_model;
    // Vectoring CORDIC, sixteen micro-rotations
    static function int cordic_angle(longint x_in, longint y_in);
      int atan_table[16] = '{8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1, 1, 0};
      longint x = x_in;
      longint y = y_in;
      longint x_next;
      int z = 0;
      if (x < 0) begin
        x = -x;
        y = -y;
        z = -32768;
      end
      for (int i = 0; i < 16; i++) begin
        if (y >= 0) begin
          x_next = x + (y >>> i);
          y = y - (x >>> i);
          z = z + atan_table[i];
        end else begin
          x_next = x - (y >>> i);
          y = y + (x >>> i);
          z = z - atan_table[i];
        end
        x = x_next;
      end
      return int'(signed'(16'(z)));
    endfunction

    static function longint round_shift(longint value, int shift);
      if (shift < 0) return value <<< -shift;
      if (shift == 0) return value;
      return (value + (longint'(1) <<< (shift - 1))) >>> shift;
    endfunction

    static function longint saturate(longint value, longint limit);
      if (value > limit) return limit;
      if (value < -limit) return -limit;
      return value;
    endfunction
  endclass

  // Scenario
  int true_index;
  int phase_base;
  int integer_offset;
  int frac_value;
  int slope_acq;
  bit dead_branch;
  bit quality_low;
  int narrow_requests;
  int narrow_seen;
  bit narrow_now;
  bit narrow_then_low;
  int echo_requests;
  int echo_seen;
  bit echo_now;
  bit echo_acquire;
  int fade_requests;
  int notch_requests;
  int notch_every;
  bit notch_doubt;
  int fade_acquire;
  int fade_seen;
  int fade_doubts;
  bit fade_now;
  bit fade_doubt;
  int coherent_clear_drawn;
  int drop_requests;
  int drops_done;
  int skip_requests;
  int skips_done;
  bit notch_loss;
  int notch_loss_raw;
  int notch_losses;
  bit notch_loss_now;
  int step_requests;
  int steps_done;
  bit timing_shift;
  bit [TPS_BITS-1:0] frame_bits[2];

  // Expected loop state
  longint cfo_integ;
  longint cfo_expect;
  longint sfo_integ;
  // Sampling-loop updates since the acquisition load, and the most that any
  // acquisition reached
  int sfo_updates;
  int sfo_updates_most;
  longint sfo_expect;
  // Slope of the last kept symbol, waiting for the next one to be usable too,
  // and whether the one before it was
  bit slope_before;
  bit slope_held;
  longint slope_held_error;
  int slope_incoherent;
  int slope_out_of_range;
  int slope_held_dropped;
  int slope_taken;
  int windows_seen;
  int clean_from;
  acq_state_e last_state;
  bit tracking;
  int last_tag;
  int last_true;
  bit have_last;
  int last_epoch;
  int tag_offset;
  bit model_sync;
  int model_frame;
  bit [15:0] recent_bits;
  bit [15:0] recent_valid;
  bit [TPS_BITS-1:0] model_bits;
  bit [TPS_BITS-1:0] model_mask;
  bit model_latch;
  bit [TPS_BITS-1:0] latch_bits;
  bit [TPS_BITS-1:0] latch_mask;
  int model_frame_cnt;
  int model_last_index;

  // Counters
  int cycle;
  int measured;
  int kept;
  int pi_checks;
  int cpe_ramp_checks;
  int frames_checked;
  int slips_seen;
  int slip_kept_epochs;
  int losses_seen;
  int syncs_plain;
  int syncs_inverse;
  int gaps_seen;
  int drop_sums;
  int young_gaps;
  bit slope_coherent_last;
  int ramp_gap_wide;
  int ramp_gap_refused;
  real drift_rad;
  int last_metric_index;
  int kept_long_gaps;
  int ended_long_gaps;
  bit [3:0] epoch_phases;
  int moves_seen;
  int resets_done;
  int timeout_start;
  int timeout_losses;
  int timeouts_seen;

  // Samples and guard-correlator symbol starts
  int sample_phase;
  int sample_count;
  int sym_shift_pending;
  int period;
  int guard_code;
  int useful;
  int log2n;
  int carrier_step;
  longint slope_gain;
  // Timing-ramp step per slope angle, round(2^20 / D)
  longint inv_d;
  // Common phase and timing ramp of the epoch, checked at every kept ack
  longint cpe_expect;
  longint ramp_expect;
  // Ramp without the pending slope, with the predicted step in its place, and
  // the state of the one-symbol-late confirmation
  longint ramp_alt;
  bit ramp_pending;
  bit ramp_before;
  // Trusted slope in 2^-3 LSB of angle, and the angle of the slope the sampling loop holds
  longint trust;
  int trust_updates;
  longint slope_held_angle;
  int last_raw_kept;
  // Ramp around the delay steps: the value before each step, the moves over the
  // two symbols it mixes, and the bound from the trusted slope
  longint step_ramp_from;
  int step_ramp_left;
  longint step_ramp_bound;
  int step_ramp_checks;
  longint step_ramp_worst;
  // Delay steps that mix two symbols: the first passes both slope tests with its
  // angle off, the second fails the agreement test
  int mix_requests;
  int mix_stage;
  int mix_stage_meas;
  // Gaps whose drift is checked against the ramp, and those beyond half a turn
  bit gap_drift_check;
  longint ramp_before_gap;
  int long_drift_gaps;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    valid <= 1'b0;
    sym_start <= 1'b0;
    if (rst_n) begin
      if (sample_phase == SAMPLE_SPACING - 1) begin
        sample_phase <= 0;
        valid <= 1'b1;
        if (sample_count >= period - 1 + sym_shift_pending) begin
          sample_count <= 0;
          sym_start <= 1'b1;
          sym_shift_pending <= 0;
        end else begin
          sample_count <= sample_count + 1;
        end
      end else begin
        sample_phase <= sample_phase + 1;
      end
    end
  end

  // The symbol start falls BACKOFF samples into the window
  int since_window;
  int last_offset;

  always @(posedge clk) begin
    if (!rst_n) begin
      windows_seen <= 0;
    end
    if (!rst_n || gisync_restart) begin
      since_window <= -1;
    end else if (valid) begin
      if (win_start) begin
        if (trace)
          $display("[%0d] window %0d offset %0d", cycle, win_desc.tag, win_desc.win_offset);
        since_window <= 1;
        windows_seen <= windows_seen + 1;
      end else if (since_window >= 0) begin
        since_window <= since_window + 1;
      end
      if (sym_start && since_window >= 0 && !win_start && tracking && !timing_shift) begin
        if (since_window != BACKOFF)
          $fatal(1, "symbol start %0d samples into the window", since_window);
      end
    end
  end

  // Sequencer model measuring every window that is not dropped
  typedef struct {
    sym_desc_t desc;
    int true_index;
    int cycle_ready;
  } window_t;
  window_t pending[$];
  bit meas_busy;
  int ack_wait;
  int meas_true;

  // Integral shift of sampling-loop update k after the load, floor(log2 k)
  // until it reaches KI_SHIFT
  function automatic int gear_shift(int k);
    int shift;
    shift = 0;
    while ((shift < SFO_KI) && (k >= (2 << shift))) shift++;
    return shift;
  endfunction

  function automatic coherent_t polar(real magnitude, real angle);
    coherent_t value;
    value.re = COHERENT_W'($rtoi(magnitude * $cos(angle)));
    value.im = COHERENT_W'($rtoi(magnitude * $sin(angle)));
    return value;
  endfunction

  function automatic real uniform(real low, real high);
    return low + (high - low) * $itor($urandom_range(1_000_000, 0)) / 1_000_000.0;
  endfunction

  bit  step_now;
  real step_angle;
  real mix_angle;

  function automatic void set_metrics(int index, int raw);
    int  phase = (index + phase_base) % 4;
    int  decoy = (phase + $urandom_range(3, 1)) % 4;
    int  coherent_mode;
    real common_angle = uniform(-3.14159265, 3.14159265);
    int  frame = index / SYMBOLS_PER_FRAME;
    int  position = index % SYMBOLS_PER_FRAME;
    bit  tps_bit = frame_bits[frame%2][position];
    int  applied = (int'(cfo) + (carrier_step / 2)) >>> (PHASE_W - log2n);
    int  residual = integer_offset - applied;
    // A wrong phase that wins by less than a quarter is neither a slip nor a good symbol
    narrow_now = tracking && !quality_low && (narrow_requests > 0);
    if (narrow_now) begin
      narrow_requests--;
      if (narrow_requests == 0 && narrow_then_low) quality_low = 1;
    end
    vote_off_wanted = ($unsigned($random(vote_seed)) % 4 == 0);
    mix_stage = (mix_stage == 1) ? 2 : 0;
    if (mix_stage == 0 && tracking && mix_requests > 0 && !quality_low && !narrow_now) begin
      mix_requests--;
      mix_stage = 1;
    end
    mix_stage_meas = mix_stage;
    step_now = tracking && (step_requests > 0);
    if (step_now) begin
      step_requests--;
      steps_done++;
    end
    step_angle = uniform(-3.14159265, 3.14159265);
    mix_angle = uniform(1000.0, 3000.0) * (($urandom_range(1, 0) == 0) ? 1.0 : -1.0) * 3.14159265 / 32768.0;

    // Behind an echo at N/12 a wrong class has the largest energy by far, and
    // only the coherent correlation shows the sent phase
    echo_now = !quality_low && !narrow_now && (echo_acquire || (tracking && echo_requests > 0));
    if (echo_now && tracking && !echo_acquire) echo_requests--;

    // Behind a stronger echo at low SNR the sent class also falls under the
    // coherent floor. The decoy's energy, four times the sent class's and more,
    // must be refused. In tracking the sent class is kept where its ratio is
    // the largest, and the symbol is bad otherwise. Acquisition must wait for
    // a phase that is not refused.
    // Behind an echo at exactly N/12 near antiphase the sent class lies in the
    // notch on one symbol of every notch_every, which is refused
    notch_doubt = 0;
    if (tracking && !quality_low && !narrow_now && !echo_now && notch_requests > 0) begin
      notch_requests--;
      notch_doubt = (notch_requests % notch_every == notch_every / 2);
    end
    fade_now = !quality_low && !narrow_now && !echo_now &&
        (notch_doubt || (tracking && fade_requests > 0) ||
         (!tracking && fade_acquire > 0 && residual == 0));
    // The first symbol after one lost or repeated upstream, with the sent class
    // in the notch and under the coherent floor. The decoy at the channel's
    // peak holds 1.5 to 3.5 times the expected class's energy and more than
    // four times the sent class's. It must be refused, so the symbol is bad
    // and the slip is taken on the next one.
    notch_loss_now = tracking && (raw == notch_loss_raw) && !quality_low && !narrow_now && !echo_now && !fade_now;
    if (notch_loss_now) decoy = (phase + 2) % 4;
    fade_doubt = 0;
    if (notch_doubt) begin
      fade_doubt = 1;
    end else if (fade_now && tracking) begin
      fade_requests--;
      fade_doubt = (fade_requests % 2 == 1);
    end else if (fade_now) begin
      fade_acquire--;
    end
    if (notch_loss_now) begin
      fade_doubt = 1;
      notch_losses++;
    end

    // Coherent correlation clear on the sent phase (1), on a decoy whose ratio
    // to its class energy beats the rest twice over but stays below 2/5
    // (2), on a decoy that beats the sent phase by less than twice (3), on the
    // sent phase under 2/5 but twice the rest (4), on a rival under 2/5 above
    // the sent phase (5), or with no class standing out (0). Signs do not line up while an integer offset is left.
    if (narrow_now) coherent_mode = (narrow_requests % 2 == 0) ? 2 : 3;
    else if (fade_now) coherent_mode = fade_doubt ? 5 : 4;
    else if (notch_loss_now) coherent_mode = 4;
    else if (quality_low || residual != 0) coherent_mode = 0;
    else if (echo_now) coherent_mode = 1;
    else coherent_mode = $urandom_range(1, 0);
    if (coherent_mode == 1) coherent_clear_drawn++;

    for (int b = 0; b < NB; b++) begin
      bit dead = (b == 1) && dead_branch;
      logic [SP_PHASES-1:0][METRIC_W-1:0] energy;
      real angle = $itor($urandom_range(4000, 0) - 2000) * 3.14159265 / 32768.0;
      real slope_angle = $itor(
          tracking ? $urandom_range(600, 0) - 300 : slope_acq
      ) * 3.14159265 / 32768.0;
      real magnitude = $itor($urandom_range(2_000_000, 200_000));
      // A residual drift turns the slope in proportion to the windows since the
      // last measured symbol
      if (tracking && drift_rad != 0.0) slope_angle = drift_rad * $itor(index - last_metric_index);
      // A delay step puts the slope anywhere on the turn, the same on every branch
      if (step_now) slope_angle = step_angle;
      if (mix_stage == 1) slope_angle = mix_angle;
      if (mix_stage == 2) slope_angle = step_angle;
      case ($urandom_range(3, 0))
        0: power_bits[b] = (power_bits[b] < 31) ? power_bits[b] + 1 : 31;
        1: power_bits[b] = (power_bits[b] > 4) ? power_bits[b] - 1 : 4;
        default: ;
      endcase

      // Now and then a lasting step of 15 to 24 dB, which the floor must let
      // through once the ratio and the vote have passed at the new level
      if ($urandom_range(47, 0) == 0) begin
        if ($urandom_range(1, 0) == 0) power_bits[b] -= $urandom_range(8, 5);
        else power_bits[b] += $urandom_range(8, 5);
        if (power_bits[b] < 4) power_bits[b] = 4;
        if (power_bits[b] > 31) power_bits[b] = 31;
      end
      draw_quality(b, !(quality_low || dead), quality[b], power[b]);
      // The first mixed symbol agrees well, the second passes the lock ratio but
      // fails the agreement test
      if (mix_stage == 1 && !dead && power[b] != 0) quality[b] = METRIC_W'((longint'(power[b]) * 6) / 10);
      if (mix_stage == 2 && !dead && power[b] != 0) quality[b] = METRIC_W'((longint'(power[b]) * 38) / 100);
      draw_votes(!(quality_low || dead), votes[b], pilots[b]);
      // A dead branch that is left out carries a strong wrong phase, which wins
      // the phase pick if the sums ever take the previous symbol's branches
      for (int p = 0; p < SP_PHASES; p++) begin
        if (notch_loss_now && !dead) begin
          if (p == phase) energy[p] = METRIC_W'($urandom_range(300_000, 150_000));
          else if (p == decoy) energy[p] = METRIC_W'($urandom_range(3_500_000, 3_000_000));
          else if (p == (phase - skip_amount + 4) % 4) energy[p] = METRIC_W'($urandom_range(1_900_000, 1_000_000));
          else energy[p] = METRIC_W'($urandom_range(900_000, 600_000));
        end else if (narrow_now && !dead && (p == phase || p == decoy)) begin
          energy[p] = (p == phase) ? METRIC_W'(1_600_000) :
              METRIC_W'($urandom_range(1_900_000, 1_700_000));
        end else if ((echo_now || fade_now) && !dead && p == phase) begin
          // The echo leaves the sent class the weakest
          energy[p] = METRIC_W'($urandom_range(300_000, 150_000));
        end else if (p == phase && !dead) begin
          energy[p] = METRIC_W'($urandom_range(2_000_000, 1_500_000));
        end else if (dead && !quality_low && p == decoy) begin
          energy[p] = METRIC_W'($urandom_range(3_500_000, 3_000_000));
        end else if (quality_low && tracking && p == decoy) begin
          // A tracked symbol that no branch passes shows a wrong phase, which
          // must not be taken as a slip
          energy[p] = METRIC_W'($urandom_range(3_500_000, 3_000_000));
        end else if ((echo_now || fade_now) && !dead && p == decoy) begin
          energy[p] = METRIC_W'($urandom_range(3_500_000, 3_000_000));
        end else if (coherent_mode == 0) begin
          // Without a coherent winner the energies decide, and a real slip is
          // only taken from them while the expected class keeps over a quarter
          // of the winner's energy, as every balanced channel gives
          energy[p] = METRIC_W'($urandom_range(900_000, 600_000));
        end else begin
          energy[p] = METRIC_W'($urandom_range(900_000, 0));
        end
      end
      phase_energy[b] <= energy;

      // A dead branch shows a strong coherent decoy too, which must stay out
      // of the sums
      for (int p = 0; p < SP_PHASES; p++) begin
        real share;
        real coherent_angle;
        coherent_angle = uniform(-3.14159265, 3.14159265);
        if (dead && !quality_low && p == decoy) begin
          share = 0.9;
        end else if (!dead && coherent_mode == 1 && p == phase) begin
          share = uniform(0.6, 0.9);
          coherent_angle = common_angle;
        end else if (!dead && coherent_mode == 2 && p == decoy) begin
          share = 0.3;
          coherent_angle = common_angle;
        end else if (!dead && coherent_mode == 3 && p == decoy) begin
          share = 0.5;
          coherent_angle = common_angle;
        end else if (!dead && coherent_mode == 3 && p == phase) begin
          share = 0.4;
          coherent_angle = common_angle;
        end else if (!dead && echo_now && p == decoy) begin
          share = uniform(0.04, 0.05);
        end else if (!dead && coherent_mode == 4 && p == phase) begin
          share = uniform(0.15, 0.3);
          coherent_angle = common_angle;
        end else if (!dead && coherent_mode == 5 && p == phase) begin
          share = uniform(0.15, 0.18);
          coherent_angle = common_angle;
        end else if (!dead && coherent_mode == 5 && p == (decoy + 1) % 4 && p != phase) begin
          // The rival lines up across branches too, or two branches can cancel it
          // and leave the sent class with the largest ratio
          share = 0.25;
          coherent_angle = common_angle;
        end else if (!dead && coherent_mode == 5 && p == (decoy + 2) % 4 && (decoy + 1) % 4 == phase) begin
          share = 0.25;
          coherent_angle = common_angle;
        end else if (coherent_mode == 2) begin
          share = uniform(0.0, 0.01);
        end else begin
          share = uniform(0.0, 0.05);
        end
        coherent[b][p] <= polar($itor(energy[p]) * share, coherent_angle);
      end
      for (int o = 0; o < CFO_OFFSETS; o++) begin
        cfo_metric[b][o] <= (o == CFO_RANGE_MAX + residual && !dead) ? METRIC_W
            '($urandom_range(3_000_000, 2_000_000)) : METRIC_W'($urandom_range(1_000_000, 0));
      end
      if (dead) begin
        cpe_corr[b].re <= $urandom;
        cpe_corr[b].im <= $urandom;
        slope_corr[b].re <= $urandom;
        slope_corr[b].im <= $urandom;
        tps_metric[b] <= $urandom;
      end else begin
        cpe_corr[b].re <= CORR_W'($rtoi(magnitude * $cos(angle)));
        cpe_corr[b].im <= CORR_W'($rtoi(magnitude * $sin(angle)));
        slope_corr[b].re <= CORR_W'($rtoi(magnitude * $cos(slope_angle)));
        slope_corr[b].im <= CORR_W'($rtoi(magnitude * $sin(slope_angle)));
        tps_metric[b] <= tps_bit ? -METRIC_W'($urandom_range(
            1_000_000, 1000
        )) : METRIC_W'($urandom_range(
            1_000_000, 1000
        ));
      end
    end

    // The vote is off on one symbol in four, but not on one that a branch
    // fails by its votes, so that those still count
    lock_vote = 4'(LOCK_VOTE);
    if (vote_off_wanted) begin
      lock_vote = 4'd0;
      for (int b = 0; b < NB; b++) begin
        if (int'(votes[b]) * 16 < LOCK_VOTE * int'(pilots[b])) lock_vote = 4'(LOCK_VOTE);
      end
    end
    last_metric_index = index;
  endfunction

  always @(posedge clk) begin
    meas_valid <= 1'b0;
    if (!rst_n) begin
      pending.delete();
      meas_busy <= 0;
    end else begin
      if (win_start) begin
        window_t window;
        int skip;
        window.desc = win_desc;
        skip = (skip_requests != skips_done) ? skip_amount : 0;
        true_index <= true_index + 1 + skip;
        window.true_index  = true_index + skip;
        window.cycle_ready = cycle + useful * SAMPLE_SPACING + $urandom_range(600, 20);
        if (skip != 0) begin
          skips_done <= skips_done + 1;
          slip_raw   <= int'(win_desc.tag) + (notch_loss ? 1 : 0);
          if (notch_loss) notch_loss_raw <= int'(win_desc.tag);
        end
        if (drop_requests != drops_done) begin
          drops_done <= drops_done + 1;
        end else begin
          pending.push_back(window);
        end
      end
      if (!meas_busy && pending.size() > 0 && cycle >= pending[0].cycle_ready) begin
        window_t window;
        window = pending.pop_front();
        meas_valid <= 1'b1;
        meas_desc  <= window.desc;
        meas_true  <= window.true_index;
        set_metrics(window.true_index, int'(window.desc.tag));
        meas_busy <= 1;
        ack_wait  <= 0;
      end else if (meas_busy) begin
        ack_wait <= ack_wait + 1;
        if (ack_wait > 300) $fatal(1, "no measurement ack");
        if (meas_ack) meas_busy <= 0;
      end
    end
  end

  // Lock ratio: quality * 2^13 above THRESH times the power of both symbols,
  // the power at least a sixteenth of the recent power, and at least VOTE
  // sixteenths of the continual pilots voting. The recent power follows every
  // symbol that passes the ratio and the vote, and one that fails the floor
  // only when three quarters of the pilots vote.
  longint power_recent[NB];
  logic [NB-1:0] pass_now;
  logic [NB-1:0] pilots_now;
  logic [NB-1:0] follow_now;
  int floor_blocks;
  int vote_blocks;
  int floor_held;
  int floor_held_vote_off;
  int power_bits[NB];

  // A branch that failed the floor on its last symbol, and the recent power then
  bit floor_blocked[NB];
  longint blocked_recent[NB];
  int readmitted;

  function automatic bit vote_pass(int b);
    return int'(votes[b]) * 16 >= int'(lock_vote) * int'(pilots[b]);
  endfunction

  function automatic bit step_vote_pass(int b);
    return int'(votes[b]) * 4 >= 3 * int'(pilots[b]);
  endfunction

  function automatic logic [NB-1:0] follow_pass();
    follow_pass = pilots_pass();
    for (int b = 0; b < NB; b++) begin
      if (longint'(power[b]) * 16 < power_recent[b] && !step_vote_pass(b)) follow_pass[b] = 1'b0;
    end
  endfunction

  function automatic logic [NB-1:0] pilots_pass();
    for (int b = 0; b < NB; b++) begin
      pilots_pass[b] = ((longint'(quality[b]) * 8192) > (longint'(LOCK_THRESH) * longint'(power[b])))
          && vote_pass(b);
    end
  endfunction

  function automatic logic [NB-1:0] ratio_pass();
    ratio_pass = pilots_pass();
    for (int b = 0; b < NB; b++) begin
      if (longint'(power[b]) * 16 < power_recent[b]) ratio_pass[b] = 1'b0;
    end
  endfunction

  // Pilot counts of 2K, 8K or any table, drawn against the reset VOTE share.
  // A passing symbol mostly carries three quarters of the votes or more, as a
  // signal does, and about one in five fewer, as a tone on one pilot now and
  // then does. With the vote off fewer come on most symbols. Both bounds are
  // hit exactly now and then, and a passing symbol now and then loses the
  // vote.
  function automatic void draw_votes(bit pass, output logic [CP_COUNT_W-1:0] votes_value,
                                     output logic [CP_COUNT_W-1:0] pilots_value);
    int count;
    int least;
    int three_quarters;
    int vote_draw;
    case ($urandom_range(3, 0))
      0: count = 45;
      1: count = 177;
      default: count = $urandom_range(CP_MAX, 0);
    endcase
    least = (LOCK_VOTE * count + 15) / 16;
    three_quarters = (3 * count + 3) / 4;
    pilots_value = CP_COUNT_W'(count);
    if (pass && $urandom_range(127, 0) != 0) begin
      if ($urandom_range(7, 0) == 0) begin
        votes_value = CP_COUNT_W'(least);
      end else begin
        votes_value = CP_COUNT_W'($urandom_range(count, least));
        vote_draw = $unsigned($random(vote_seed)) % 8;
        if (vote_draw == 0) votes_value = CP_COUNT_W'(three_quarters);
        else if (vote_draw > (vote_off_wanted ? 6 : 2) && count > three_quarters)
          votes_value = CP_COUNT_W'(three_quarters +
                                    $unsigned($random(vote_seed)) % (count - three_quarters + 1));
      end
    end else if (pass || $urandom_range(1, 0) == 0) begin
      votes_value = (least > 0) ? CP_COUNT_W'($urandom_range(least - 1, 0)) : '0;
    end else begin
      votes_value = CP_COUNT_W'($urandom_range(count, 0));
    end
  endfunction

  function automatic void update_recent(logic [NB-1:0] pass, bit clear);
    for (int b = 0; b < NB; b++) begin
      if (clear) power_recent[b] = 0;
      else if (pass[b]) power_recent[b] = (power_recent[b] + longint'(power[b])) / 2;
    end
  endfunction

  // Power at any level up to 2^31, log-uniform, with quality on the wanted
  // side of the bound and now and then exactly at it, or silence
  function automatic void draw_quality(int branch, bit pass, output logic [METRIC_W-1:0] quality_value,
                                       output logic [METRIC_W-1:0] power_value);
    longint power_draw;
    longint bound;
    int bits = power_bits[branch];
    // A passing symbol now and then drops 8 to 32 times below the level, so
    // the ratio passes and the floor may fail
    if (pass && $urandom_range(23, 0) == 0) begin
      bits = bits - $urandom_range(5, 3);
      if (bits < 4) bits = 4;
    end
    power_draw = longint'($urandom_range((1 << (bits - 1)) - 1, 0)) + (longint'(1) << (bits - 1));
    if (power_draw > 32'h7FFF_FFFF) power_draw = 32'h7FFF_FFFF;
    bound = (longint'(LOCK_THRESH) * power_draw) / 8192;
    if (!pass && $urandom_range(15, 0) == 0) begin
      quality_value = '0;
      power_value   = '0;
      return;
    end
    power_value = METRIC_W'(power_draw);
    case ($urandom_range(7, 0))
      0: begin
        // A power in whole units of 2^13 puts the bound exactly on an integer quality
        power_draw  = (power_draw >> 13 == 0) ? 8192 : (power_draw >> 13) << 13;
        power_value = METRIC_W'(power_draw);
        bound = (longint'(LOCK_THRESH) * power_draw) / 8192;
        quality_value = METRIC_W'(pass ? bound + 1 : bound);
      end
      default: begin
        if (pass) quality_value = METRIC_W'(bound + 1 + longint'($urandom_range(32'(bound * 3), 0)));
        else quality_value = METRIC_W'(longint'($urandom_range(32'(bound), 0)));
      end
    endcase
  endfunction

  // Expected sums of the included branches
  function automatic void included_sums(output longint cpe_re, output longint cpe_im,
                                        output longint slope_re, output longint slope_im,
                                        output longint tps_sum);
    bit [NB-1:0] ok;
    cpe_re   = 0;
    cpe_im   = 0;
    slope_re = 0;
    slope_im = 0;
    tps_sum  = 0;
    ok = pass_now;
    if (ok == '0) ok = '1;
    for (int b = 0; b < NB; b++) begin
      if (ok[b]) begin
        cpe_re += longint'(cpe_corr[b].re);
        cpe_im += longint'(cpe_corr[b].im);
        slope_re += longint'(slope_corr[b].re);
        slope_im += longint'(slope_corr[b].im);
        tps_sum += longint'(signed'(tps_metric[b]));
      end
    end
  endfunction

  // The slope is usable when the continual pilots of the included branches
  // agree, 16 Q > 7 P, and its rate stays within +-2^24 before the shift by 8
  function automatic bit slope_usable(longint error);
    bit [NB-1:0] ok;
    longint quality_sum;
    longint power_sum;
    bit coherent;
    ok = pass_now;
    if (ok == '0) ok = '1;
    quality_sum = 0;
    power_sum = 0;
    for (int b = 0; b < NB; b++) begin
      if (ok[b]) begin
        quality_sum += longint'(quality[b]);
        power_sum += longint'(power[b]);
      end
    end
    coherent = 16 * quality_sum > 7 * power_sum;
    slope_coherent_last = coherent;
    if (!coherent) slope_incoherent++;
    else if (error < -(longint'(1) << 24) || error >= (longint'(1) << 24)) slope_out_of_range++;
    return coherent && error >= -(longint'(1) << 24) && error < (longint'(1) << 24);
  endfunction

  // The ramp scales the rate limit by the tag step, since a slope after
  // dropped windows spans the gap. Called after slope_usable.
  function automatic bit ramp_usable(longint error, int periods);
    longint limit = longint'(periods) << 24;
    bit in_range = error >= -limit && error < limit;
    if (periods > 1 && slope_coherent_last) begin
      if (in_range && (error < -(longint'(1) << 24) || error >= (longint'(1) << 24))) ramp_gap_wide++;
      if (!in_range) ramp_gap_refused++;
    end
    return slope_coherent_last && in_range;
  endfunction

  function automatic longint wrap16(longint value);
    return ((value + 32768) & 'hFFFF) - 32768;
  endfunction

  // Ramp units of an unwrapped slope angle, (A * INV_D + 128) >> 8 modulo 2^28
  function automatic longint ramp_units(longint angle);
    return ((angle * inv_d + 128) >>> 8) & 'hFFF_FFFF;
  endfunction

  function automatic longint signed28(longint value);
    return ((value + (longint'(1) << 27)) & 'hFFF_FFFF) - (longint'(1) << 27);
  endfunction

  // Class energies over the branches included in the sum cycle (state 5 of
  // the measurement reduction), checked in the next cycle, where the phase
  // decision first reads them
  longint energy_expected[SP_PHASES];
  logic [NB-1:0] energy_included;
  always @(posedge clk) begin
    if (rst_n && dut.u_meas.state_r == 4'd6) begin
      for (int p = 0; p < SP_PHASES; p++) begin
        if (longint'(dut.u_meas.energy_r[p]) != energy_expected[p]) begin
          $fatal(1, "class %0d energy sum %0d, expected %0d over branches %b", p,
                 dut.u_meas.energy_r[p], energy_expected[p], energy_included);
        end
      end
    end
    if (rst_n && dut.u_meas.state_r == 4'd5) begin
      energy_included = dut.u_meas.include_r;
      for (int p = 0; p < SP_PHASES; p++) begin
        energy_expected[p] = 0;
        for (int b = 0; b < NB; b++) begin
          if (dut.u_meas.include_r[b]) energy_expected[p] += longint'(phase_energy[b][p]);
        end
      end
    end
  end

  // TPS model with shift register, sync and frame register
  function automatic void tps_model(int index, bit bit_value, bit bit_valid, int advance, bit lose);
    int position = index % SYMBOLS_PER_FRAME;
    if (advance >= 16) begin
      recent_bits  = 16'(bit_value);
      recent_valid = 16'(bit_valid);
    end else begin
      recent_bits  = (recent_bits << advance) | 16'(bit_value);
      recent_valid = (recent_valid << advance) | 16'(bit_valid);
    end
    model_latch = 0;
    if (model_sync && !lose && advance < SYMBOLS_PER_FRAME) begin
      if (model_last_index + advance >= SYMBOLS_PER_FRAME) begin
        model_frame_cnt++;
        if (model_last_index != SYMBOLS_PER_FRAME - 1) begin
          model_latch = 1;
          latch_bits  = model_bits;
          latch_mask  = model_mask;
        end
        model_bits = '0;
        model_mask = '0;
      end
      if (position != (model_last_index + advance) % SYMBOLS_PER_FRAME) begin
        $fatal(1, "model index drift");
      end
      model_bits[position] = bit_value;
      model_mask[position] = bit_valid;
      model_last_index = position;
      if (position == SYMBOLS_PER_FRAME - 1) begin
        model_latch = 1;
        latch_bits  = model_bits;
        latch_mask  = model_mask;
      end
      if (position == 16 && &recent_valid && recent_bits != SYNC_WORD && recent_bits != ~SYNC_WORD) begin
        model_sync = 0;
      end
    end else if (!lose && &recent_valid && (recent_bits == SYNC_WORD || recent_bits == ~SYNC_WORD)) begin
      model_sync = 1;
      model_last_index = 16;
      model_frame_cnt = (recent_bits == SYNC_WORD) ? 0 : 1;
      if (position != 16) $fatal(1, "sync word found at frame position %0d", position);
      if (recent_bits == SYNC_WORD) syncs_plain++;
      else syncs_inverse++;
      if (trace) $display("sync at true symbol %0d, frame counter %0d", index, model_frame_cnt);
      model_bits = '0;
      model_mask = '0;
      for (int i = 0; i < 16; i++) begin
        model_bits[16-i] = recent_bits[i];
        model_mask[16-i] = 1'b1;
      end
    end else begin
      model_sync = 0;
    end
  endfunction

  // Frames latched by the design, compared when the model latches
  bit [TPS_BITS-1:0] dut_frames_bits[$];
  bit [TPS_BITS-1:0] dut_frames_mask[$];
  int pi_check_at;
  int slip_raw;
  int skip_amount;
  int tag_extra;
  bit slip_seen_now;
  bit flush_seen;

  // A flush or a stop between measurements clears the recent power before
  // the next one is reduced
  bit clear_waiting;
  bit clear_before;
  acq_state_e state_at_meas;
  longint sfo_first_expect;
  bit trace;
  int good_run;
  int bad_run;
  bit lock_model;
  int lock_checks;

  // Checks at every acknowledged measurement
  always @(posedge clk) begin
    if (rst_n && meas_valid) begin
      state_at_meas = acq_state;
      flush_seen = 0;
      clear_before = clear_waiting;
      clear_waiting = 0;
      slip_seen_now = 0;
    end
    if (rst_n && flush) flush_seen = 1;
    if (!rst_n || flush || !run) clear_waiting = 1;
    if (rst_n && slip) begin
      slips_seen++;
      slip_seen_now = 1;
    end
    if (rst_n && tps_frame_valid) begin
      dut_frames_bits.push_back(tps_bits);
      dut_frames_mask.push_back(tps_mask);
    end
    if (rst_n && meas_ack) begin
      measured++;
      if (clear_before) update_recent('0, 1'b1);
      pass_now = ratio_pass();
      for (int b = 0; b < NB; b++) begin
        if (!pass_now[b] && (longint'(quality[b]) * 8192 > longint'(LOCK_THRESH) * longint'(power[b]))) begin
          if (longint'(power[b]) * 16 < power_recent[b]) floor_blocks++;
          else vote_blocks++;
        end
      end
      pilots_now = pilots_pass();
      follow_now = follow_pass();
      for (int b = 0; b < NB; b++) begin
        if (pass_now[b] && floor_blocked[b] && longint'(power[b]) * 16 < blocked_recent[b])
          readmitted++;
        floor_blocked[b]  = pilots_now[b] && !pass_now[b] && !flush_seen;
        blocked_recent[b] = power_recent[b];
        if (pilots_now[b] && !follow_now[b]) begin
          floor_held++;
          if (lock_vote == 0) floor_held_vote_off++;
        end
      end
      update_recent(follow_now, flush_seen);
      if (trace) begin
        $display("[%0d] ack raw %0d true %0d state %s keep %0b tag %0d phase %0d cfo %0d sfo %0d",
                 cycle, meas_desc.tag, meas_true, state_at_meas.name(), meas_keep, ack_desc.tag,
                 ack_desc.pilot_phase, cfo, sfo);
      end
      // Lock and lock loss from pilot quality of tracked symbols
      if (state_at_meas == ACQ_TRACK) begin
        bit good_now;
        good_now = 0;
        good_now = |pass_now && !narrow_now && !fade_doubt;
        if (narrow_now && |pass_now) narrow_seen++;
        if (echo_now && |pass_now) echo_seen++;
        if (fade_now && |pass_now) fade_seen++;
        if (fade_doubt && |pass_now) fade_doubts++;
        if (branch_ok != pass_now) begin
          $fatal(1, "branch_ok %b, model %b, quality %p power %p recent %p votes %p pilots %p VOTE %0d",
                 branch_ok, pass_now, quality, power, power_recent, votes, pilots, lock_vote);
        end
        if (good_now) begin
          good_run++;
          bad_run = 0;
          if (good_run >= LOCK_SYMBOLS) lock_model = 1;
        end else begin
          // A refused phase holds the good run and still counts as bad
          if (!(fade_doubt && |pass_now)) good_run = 0;
          bad_run++;
        end
        if (flush_seen != (bad_run >= LOSS_SYMBOLS)) begin
          $fatal(1, "flush %0b after %0d bad symbols", flush_seen, bad_run);
        end
        if (flush_seen) begin
          if (!lock_model) $fatal(1, "lock loss test without lock");
          lock_model = 0;
        end else if (lock != lock_model) begin
          $fatal(1, "lock %0b after %0d good symbols", lock, good_run);
        end
        lock_checks++;
      end
      if (meas_keep != (state_at_meas == ACQ_TRACK && !flush_seen)) begin
        $fatal(1, "keep %0b in acquisition state %s", meas_keep, state_at_meas.name());
      end
      if (!meas_keep && slip_seen_now) $fatal(1, "slip reported outside tracking");
      if (meas_keep) begin
        int tag;
        bit gap;
        bit new_epoch;
        int advance;
        bit lose;
        bit notch_first;
        longint cpe_re, cpe_im, slope_re, slope_im, tps_sum;
        bit clean;
        longint slope_error;
        bit usable;
        bit ramp_ok;
        int periods;
        int mix_acked;
        int frame_index;
        tag = int'(ack_desc.tag);
        kept++;
        mix_acked = mix_stage_meas;
        if (mix_acked == 1) step_ramp_from = ramp_expect;

        // Tag, phase and epoch
        // The first symbol of a notch loss keeps the old expected phase, and
        // the slip follows on the next symbol
        notch_first = (int'(meas_desc.tag) == notch_loss_raw);
        if (ack_desc.pilot_phase != 2'((meas_true + phase_base + 4 - (notch_first ? skip_amount : 0)) % 4)) begin
          $fatal(1, "pilot phase %0d for true symbol %0d", ack_desc.pilot_phase, meas_true);
        end
        lose = (int'(meas_desc.tag) == slip_raw);
        // An inserted symbol repeats a true index and moves the tag by 3 + 1
        tag_extra = (lose && skip_amount < 0) ? 4 : 0;
        if (notch_first) tag_extra = -skip_amount;
        else if (lose && (slip_raw == notch_loss_raw + 1)) tag_extra = (skip_amount + 4) % 4;
        if (lose != slip_seen_now)
          $fatal(1, "slip flag %0b at true symbol %0d", slip_seen_now, meas_true);
        if (have_last && (tag - last_tag != meas_true - last_true + tag_extra)) begin
          $fatal(1, "tag step %0d for true step %0d", tag - last_tag, meas_true - last_true);
        end
        gap = !have_last || (tag - last_tag != 1);
        if (gap) gaps_seen++;

        // The first kept symbol of a run starts an epoch, and so does a gap of
        // more than 8 windows before the trusted slope has taken 8 updates
        periods = have_last ? int'(16'(int'(meas_desc.tag) - last_raw_kept)) : 1;
        new_epoch = !have_last || (periods > 8 && trust_updates < 8);
        if (lose && !new_epoch) slip_kept_epochs++;
        if (have_last && periods > 8 && !new_epoch) kept_long_gaps++;
        if (have_last && periods > 8 && new_epoch) ended_long_gaps++;
        if (gap && !new_epoch && epoch_phases != 4'hF) young_gaps++;
        epoch_phases = (new_epoch ? 4'h0 : epoch_phases) | (4'h1 << ((meas_true + phase_base) % 4));
        if (have_last && ((int'(ack_desc.epoch) - last_epoch) & 15) != (new_epoch ? 1 : 0)) begin
          $fatal(1, "epoch %0d after %0d with gap %0b and slip %0b", ack_desc.epoch, last_epoch, gap,
                 lose);
        end
        advance = have_last ? tag - last_tag : 127;

        // Loop updates on clean symbols with a reference
        included_sums(cpe_re, cpe_im, slope_re, slope_im, tps_sum);
        clean = int'(meas_desc.tag) >= clean_from;
        slope_error = longint'(loops_model::cordic_angle(slope_re, slope_im)) * slope_gain;
        usable = slope_usable(slope_error);
        ramp_ok = ramp_usable(slope_error, (periods > 8) ? 8 : periods);
        if (new_epoch) begin
          cpe_expect = 0;
        end else if (clean) begin
          if (gap) drop_sums++;
          cpe_expect = (cpe_expect + longint'(loops_model::cordic_angle(cpe_re, cpe_im))) & 'hFFFF;
        end

        // Ramp: a slope goes in for good once the next kept symbol's is usable,
        // the prediction from the trusted slope in its place otherwise
        begin
          longint base;
          longint predicted;
          longint unwrapped;
          predicted = (trust * periods + 4) >>> 3;
          unwrapped = predicted + wrap16(longint'(loops_model::cordic_angle(slope_re, slope_im)) -
                                         predicted);
          base = (ramp_pending && ramp_ok) ? ramp_expect : ramp_alt;
          if (new_epoch) begin
            ramp_expect  = 0;
            ramp_alt     = 0;
            ramp_pending = 0;
          end else if (!clean) begin
            ramp_expect  = base;
            ramp_alt     = base;
            ramp_pending = 0;
          end else begin
            ramp_alt = (base + ramp_units(predicted)) & 'hFFF_FFFF;
            ramp_pending = ramp_ok && ramp_before;
            ramp_expect = ramp_pending ? (base + ramp_units(unwrapped)) & 'hFFF_FFFF : ramp_alt;
          end
          ramp_before = ramp_ok || !clean;
        end

        // A delay step that mixes two symbols may move the ramp by the trusted
        // slope only, never by the angle of the mixed symbol that passed the tests
        if (mix_acked == 2 && !new_epoch && step_ramp_left == 1) begin
          longint moved;
          moved = signed28(longint'(ramp) - step_ramp_from);
          if (moved < 0) moved = -moved;
          step_ramp_bound = 2 * ((2400 * inv_d) >>> 11) + 4;
          if (moved > step_ramp_worst) step_ramp_worst = moved;
          if (moved > step_ramp_bound)
            $fatal(1, "the ramp moved by %0d over a delay step that mixes two symbols, bound %0d", moved,
                   step_ramp_bound);
          step_ramp_checks++;
        end
        step_ramp_left = (mix_acked == 1 && !new_epoch) ? 1 : 0;

        // After a gap the ramp must carry the whole drift, also beyond half a turn
        // of the slope angle
        if (gap_drift_check && gap && !new_epoch && clean && ramp_pending) begin
          longint moved;
          longint drift;
          moved = signed28(longint'(ramp) - ramp_before_gap);
          drift = signed28(ramp_units(longint'($rtoi(drift_rad * 32768.0 / 3.14159265358979 *
                                                      $itor(periods)))));
          if (moved - drift > 64 || drift - moved > 64)
            $fatal(1, "the ramp moved by %0d over a gap of %0d periods, the drift is %0d", moved,
                   periods, drift);
          if (periods * drift_rad * 32768.0 / 3.14159265358979 > 32768.0) long_drift_gaps++;
        end
        ramp_before_gap = ramp;

        if (longint'(cpe) != cpe_expect || longint'(ramp) != ramp_expect) begin
          $fatal(1, "common phase %0d and timing ramp %0d at the ack, expected %0d and %0d", cpe,
                 ramp, cpe_expect, ramp_expect);
        end
        cpe_ramp_checks++;
        if (clean && !gap) begin
          longint error;
          int exact;
          // The model angle itself must agree with atan2 within a few LSB
          exact = $rtoi($atan2($itor(cpe_im), $itor(cpe_re)) * 32768.0 / 3.14159265358979);
          if (loops_model::cordic_angle(
                  cpe_re, cpe_im
              ) - exact > 4 || exact - loops_model::cordic_angle(
                  cpe_re, cpe_im
              ) > 4) begin
            $fatal(1, "model angle %0d against atan2 %0d", loops_model::cordic_angle(cpe_re, cpe_im
                   ), exact);
          end
          error = longint'(loops_model::cordic_angle(cpe_re, cpe_im)) * CFO_GAINS[guard_code];
          cfo_integ = loops_model::saturate(
              cfo_integ + loops_model::round_shift(error, log2n + CFO_KI - INTEG_FRAC),
              longint'(CFO_MAX) <<< INTEG_FRAC);
          cfo_expect = loops_model::saturate(loops_model::round_shift(cfo_integ, INTEG_FRAC) +
                                             loops_model::round_shift(error, log2n + CFO_KP),
                                             CFO_MAX);
        end

        // The sampling loop takes a held slope once the next kept symbol's is usable too
        if (slope_held && usable) begin
          trust = trust + ((((slope_held_angle <<< 3) - trust) + 4) >>> 3);
          trust_updates++;
          sfo_integ = loops_model::saturate(
              sfo_integ + loops_model::round_shift(
                  slope_held_error, 8 + gear_shift(sfo_updates + 1) - INTEG_FRAC),
              longint'(SFO_MAX) <<< INTEG_FRAC);
          sfo_expect = loops_model::saturate(
              loops_model::round_shift(sfo_integ, INTEG_FRAC) +
              loops_model::round_shift(slope_held_error, 8 + SFO_KP), SFO_MAX);
          sfo_updates++;
          slope_taken++;
          if (sfo_updates > sfo_updates_most) sfo_updates_most = sfo_updates;
        end else if (slope_held) begin
          slope_held_dropped++;
        end
        slope_held = clean && !gap && usable && slope_before;
        slope_held_error = slope_error;
        slope_held_angle = longint'(loops_model::cordic_angle(slope_re, slope_im));
        slope_before = usable;

        // Both loop outputs are compared after every kept symbol, so a refused
        // slope that moved the sampling loop is caught at once
        pi_check_at = cycle + 8;

        // TPS register and frame fields. The first symbol after a loss into the
        // notch keeps the old numbering, so its bit goes where the tag puts it.
        frame_index = notch_first ? meas_true - skip_amount : meas_true;
        tps_model(frame_index, tps_sum < 0, !gap, advance, lose);
        if (ack_desc.frame_sync != model_sync) begin
          $fatal(1, "frame sync %0b, expected %0b at true symbol %0d", ack_desc.frame_sync,
                 model_sync, meas_true);
        end
        if (model_sync && (ack_desc.sym_in_frame != SYM_IN_FRAME_W'(frame_index % SYMBOLS_PER_FRAME) ||
                           ack_desc.frame_cnt != FRAME_CNT_W'(model_frame_cnt))) begin
          $fatal(1, "frame fields %0d/%0d for true symbol %0d", ack_desc.sym_in_frame,
                 ack_desc.frame_cnt, frame_index);
        end
        if (model_sync && ((ack_desc.frame_cnt ^ FRAME_CNT_W'(frame_index / SYMBOLS_PER_FRAME)) & 1) != 0) begin
          $fatal(1, "frame counter parity does not follow the sync polarity");
        end
        if (!model_sync && (ack_desc.sym_in_frame != 0 || ack_desc.frame_cnt != 0)) begin
          $fatal(1, "frame fields not zero without sync");
        end
        if (model_latch) begin
          if (dut_frames_bits.size() != 1)
            $fatal(1, "TPS frame not latched at true symbol %0d", meas_true);
          if (dut_frames_mask[0] != latch_mask || ((dut_frames_bits[0] ^ latch_bits) & latch_mask) != '0) begin
            $fatal(1, "TPS frame bits %h mask %h, expected %h mask %h", dut_frames_bits[0],
                   dut_frames_mask[0], latch_bits, latch_mask);
          end
          frames_checked++;
          if (trace) $display("frame latched at true symbol %0d mask %h", meas_true, latch_mask);
          dut_frames_bits.delete();
          dut_frames_mask.delete();
        end

        last_tag   = tag;
        last_raw_kept = int'(meas_desc.tag);
        last_true  = meas_true;
        last_epoch = int'(ack_desc.epoch);
        have_last  = 1;
      end
      if (dut_frames_bits.size() != 0) $fatal(1, "TPS frame latched unexpectedly");
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (cycle == pi_check_at) begin
        if (longint'(cfo) != cfo_expect || longint'(sfo) != sfo_expect) begin
          $fatal(1, "loop outputs cfo %0d sfo %0d, expected %0d %0d", cfo, sfo, cfo_expect,
                 sfo_expect);
        end
        pi_checks++;
      end
      if (lock_loss) losses_seen++;
      if (acq_state != last_state) begin
        if (acq_state == ACQ_TRACK) begin
          longint cpe_re, cpe_im, slope_re, slope_im, tps_sum;
          included_sums(cpe_re, cpe_im, slope_re, slope_im, tps_sum);
          sfo_first_expect = loops_model::round_shift(
              longint'(loops_model::cordic_angle(slope_re, slope_im)) * slope_gain, 8);
          tracking = 1;
          have_last = 0;
          good_run = 0;
          bad_run = 0;
          clean_from = windows_seen;
        end
        if (last_state == ACQ_ICFO && acq_state == ACQ_PHASE) begin
          clean_from = windows_seen;
        end
        last_state = acq_state;
      end
    end
  end

  // Sequencing helpers
  task automatic wait_kept(int count);
    int target = kept + count;
    while (kept < target) @(posedge clk);
  endtask

  task automatic wait_state(acq_state_e state, int max_symbols);
    int limit = cycle + max_symbols * PERIOD_MAX * SAMPLE_SPACING;
    while (acq_state != state) begin
      @(posedge clk);
      if (cycle > limit) $fatal(1, "state %s not reached", state.name());
    end
  endtask

  task automatic acquire(int start_index, bit mode_8k, int guard_index);
    int frac_load;
    true_index = start_index;
    det_valid = 1'b0;
    guard_code = guard_index;
    log2n = mode_8k ? FFT_LOG2_MAX : FFT_LOG2_2K;
    useful = 1 << log2n;
    carrier_step = 1 << (PHASE_W - log2n);
    slope_gain = mode_8k ? SLOPE_GAINS_8K[guard_index] : SLOPE_GAINS_2K[guard_index];
    inv_d = mode_8k ? 304 : 1374;
    frac_load = (frac_value + (1 << (log2n - 9))) >>> (log2n - 8);
    period = useful + (useful >> (5 - guard_index));
    wait_cycles(period * SAMPLE_SPACING * 2);
    det_mode  = mode_8k ? MODE_8K : MODE_2K;
    det_guard = guard_e'(guard_index);
    frac_cfo  = 16'(frac_value);
    det_valid = 1'b1;
    wait_state(ACQ_ALIGN, 1);
    wait_cycles(4);
    if (cfo != PHASE_W'(frac_load)) begin
      $fatal(1, "fractional offset %0d loaded as %0d", frac_value, cfo);
    end
    if (!mode_valid || mode != det_mode || guard != guard_e'(guard_index))
      $fatal(1, "mode and guard not latched");
    if (tau_c != 14'(BACKOFF)) $fatal(1, "interpolation centre %0d", tau_c);
    wait_state(ACQ_ICFO, 2);
    if (integer_offset != 0) begin
      wait_state(ACQ_PHASE, 6);
      wait_cycles(4);
      if (cfo != PHASE_W'(frac_load + integer_offset * carrier_step)) begin
        $fatal(1, "integer offset %0d loaded as %0d", integer_offset, cfo);
      end
    end
    wait_state(ACQ_SFO, 8);
    wait_state(ACQ_TRACK, 8);
    wait_cycles(6);
    if (longint'(sfo) != sfo_first_expect) begin
      $fatal(1, "first sampling offset %0d, expected %0d", sfo, sfo_first_expect);
    end
    cfo_integ  = longint'(cfo) <<< INTEG_FRAC;
    cfo_expect = longint'(cfo);
    sfo_integ  = longint'(sfo) <<< INTEG_FRAC;
    sfo_updates = 0;
    sfo_expect = longint'(sfo);
    slope_held = 0;
    slope_before = 0;
    ramp_pending = 0;
    ramp_before = 0;
    trust = 0;
    trust_updates = 0;
    if (true_index - start_index > 8) begin
      $fatal(1, "tracking after %0d symbols", true_index - start_index);
    end
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    void'($urandom(seed));

    // Plain sync word in even frames, inverted in odd ones
    for (int f = 0; f < 2; f++) begin
      frame_bits[f] = '0;
      for (int i = 17; i < TPS_BITS; i++) frame_bits[f][i] = 1'($urandom);
      for (int i = 0; i < 16; i++) frame_bits[f][1+i] = SYNC_WORD[15-i] ^ f[0];
    end

    cycle = 0;
    good_run = 0;
    bad_run = 0;
    lock_model = 0;
    lock_checks = 0;
    meas_symbols = 8'd4;
    sample_phase = 0;
    sample_count = 0;
    sym_shift_pending = 0;
    useful = 2048;
    log2n = FFT_LOG2_2K;
    carrier_step = 1 << (PHASE_W - FFT_LOG2_2K);
    slope_gain = SLOPE_GAINS_2K[0];
    period = useful + useful / 32;
    guard_code = 0;
    windows_seen = 0;
    clean_from = 0;
    tracking = 0;
    have_last = 0;
    model_sync = 0;
    recent_valid = '0;
    last_state = ACQ_COLD;
    phase_base = $urandom_range(3, 0);
    integer_offset = $urandom_range(8, 0) - 4;
    if (integer_offset == 0) integer_offset = 3;
    frac_value = $urandom_range(2000, 0) - 1000;
    slope_acq = $urandom_range(3000, 0) - 1500;
    dead_branch = 0;
    quality_low = 0;
    narrow_requests = 0;
    narrow_seen = 0;
    narrow_then_low = 0;
    echo_requests = 0;
    echo_seen = 0;
    echo_acquire = 0;
    fade_requests = 0;
    fade_acquire = 0;
    notch_requests = 0;
    notch_every = 4;
    notch_doubt = 0;
    fade_seen = 0;
    fade_doubts = 0;
    fade_now = 0;
    fade_doubt = 0;
    coherent_clear_drawn = 0;
    foreach (power_bits[b]) begin
      power_bits[b] = $urandom_range(28, 8);
      power_recent[b] = 0;
      floor_blocked[b] = 0;
    end
    drop_requests = 0;
    drops_done = 0;
    skip_requests = 0;
    skips_done = 0;
    notch_loss = 0;
    notch_losses = 0;
    step_requests = 0;
    steps_done = 0;
    slope_held = 0;
    slope_incoherent = 0;
    slope_out_of_range = 0;
    slope_held_dropped = 0;
    slope_taken = 0;
    timing_shift = 0;
    slip_raw = -1;
    notch_loss_raw = -1;
    skip_amount = 1;
    pi_check_at = -1;
    run = 1'b0;
    det_valid = 1'b0;
    det_mode = MODE_8K;
    det_guard = GUARD_1_4;
    frac_cfo = '0;

    rst_n = 1'b0;
    wait_cycles(5);
    rst_n <= 1'b1;
    run   <= 1'b1;
    @(posedge clk);
    @(posedge clk);
    if (acq_state != ACQ_DETECT) $fatal(1, "acquisition did not start");

    // Cold start; sync is first found in an odd frame (inverted word). The sent
    // class lies under the coherent floor on the first two symbols whose
    // integer offset is gone, so the phase must wait for the next one.
    fade_acquire = 2;
    acquire(SYMBOLS_PER_FRAME - 12, 0, 0);
    if (fade_acquire != 0) $fatal(1, "%0d faded acquisition symbols left", fade_acquire);
    wait_kept(20);
    if (!lock) $fatal(1, "no lock in tracking");

    // Dead second branch for a while
    dead_branch = 1;
    wait_kept(30);
    dead_branch = 0;

    // Window move by one sample
    wait_kept(3);
    timing_shift = 1;
    last_offset = int'(win_offset);
    sym_shift_pending = 1;
    wait_kept(3);
    if (int'(win_offset) != ((last_offset + 1) & (useful - 1)))
      $fatal(1, "window did not move by one");
    moves_seen++;
    wait_kept(3);
    last_offset = int'(win_offset);
    sym_shift_pending = -1;
    wait_kept(3);
    if (int'(win_offset) != ((last_offset - 1) & (useful - 1))) begin
      $fatal(1, "window did not move back by one");
    end
    moves_seen++;
    timing_shift = 0;
    wait_kept(20);

    // Dropped window in the middle of a frame
    drop_requests = 1;
    wait_kept(80);
    if (drops_done != 1) $fatal(1, "drop not applied");

    // Upstream symbol loss, so the pilot phase steps by one
    skip_requests = 1;
    wait_kept(4);
    if (slips_seen != 1) $fatal(1, "slip count %0d", slips_seen);
    wait_kept(20);

    // Upstream symbol inserted, so the pilot phase steps by three
    skip_amount   = -1;
    skip_requests = 2;
    wait_kept(4);
    if (slips_seen != 2) $fatal(1, "slip count %0d", slips_seen);
    wait_kept(20);

    // Three symbols whose wrong phase wins narrowly
    narrow_requests = 3;
    wait_kept(6);
    if (slips_seen != 2) $fatal(1, "narrow phase win taken as a slip");
    if (narrow_seen != 3) $fatal(1, "%0d narrow phase wins judged", narrow_seen);
    wait_kept(20);

    // Six symbols behind an echo at N/12, where a wrong class has the most energy
    echo_requests = 6;
    wait_kept(8);
    if (slips_seen != 2) $fatal(1, "phase taken from the energies behind an echo at N/12");
    if (echo_seen != 6) $fatal(1, "%0d symbols behind an echo judged", echo_seen);
    wait_kept(20);

    // Delay steps, each putting one symbol's slope anywhere on the turn
    for (int i = 0; i < 12; i++) begin
      step_requests = 1;
      wait_kept(4);
    end
    if (steps_done != 12) $fatal(1, "%0d delay steps applied", steps_done);
    wait_kept(50);

    // Delay steps that mix two symbols
    for (int i = 0; i < 8; i++) begin
      mix_requests = 1;
      wait_kept(6);
    end
    if (step_ramp_checks < 6) $fatal(1, "only %0d mixed delay steps checked", step_ramp_checks);

    // Six symbols whose sent class is faded under the coherent floor, and
    // whose energies point at a decoy
    fade_requests = 6;
    wait_kept(8);
    if (slips_seen != 2) $fatal(1, "phase taken from the energies behind a faded class");
    if (fade_seen != 6 || fade_doubts != 3) begin
      $fatal(1, "%0d faded symbols judged, %0d of them bad", fade_seen, fade_doubts);
    end
    wait_kept(42);

    // Upstream symbol loss, then a dropped window after every kept symbol
    skip_amount   = 1;
    skip_requests = 3;
    wait_kept(1);
    for (int i = 0; i < 8; i++) begin
      drop_requests = drop_requests + 1;
      wait_kept(1);
    end
    if (slips_seen != 3) $fatal(1, "slip count %0d", slips_seen);
    wait_kept(20);

    // A symbol lost and then one repeated upstream, each with the sent class
    // in the notch on the first symbol after it
    notch_loss = 1;
    skip_requests = 4;
    wait_kept(4);
    if (slips_seen != 4) $fatal(1, "slip count %0d after a loss into the notch", slips_seen);
    wait_kept(20);
    skip_amount   = -1;
    skip_requests = 5;
    wait_kept(4);
    if (slips_seen != 5) $fatal(1, "slip count %0d after a repeat into the notch", slips_seen);
    if (notch_losses != 2) $fatal(1, "%0d symbols after a loss into the notch", notch_losses);
    notch_loss = 0;
    skip_amount = 1;
    wait_kept(20);

    // Stalls of 7 and 9 windows with the trusted slope trained, both of which
    // keep the epoch
    drop_requests = drop_requests + 7;
    wait_kept(6);
    drop_requests = drop_requests + 9;
    wait_kept(6);
    if (kept_long_gaps < 1) $fatal(1, "no stall of more than 8 windows kept the epoch");
    wait_kept(20);

    // A residual drift of about 0.6 and then 1.2 times the rate limit per
    // period, with gaps of 2 to 5 tags
    for (int rate = 0; rate < 2; rate++) begin
      drift_rad = (rate == 0) ? 0.18 : 0.36;
      for (int i = 0; i < 16; i++) begin
        drop_requests = drop_requests + (i % 4) + 1;
        wait_kept(2);
      end
    end
    drift_rad = 0.0;
    wait_kept(20);

    // Lock loss and a new acquisition; sync now in an even frame. Three narrow
    // phase wins lead the bad run, so lock falls five symbols after them.
    narrow_then_low = 1;
    narrow_requests = 3;
    wait_state(ACQ_DETECT, LOSS_SYMBOLS + 7);
    narrow_then_low = 0;
    wait_cycles(4);
    if (losses_seen != 1) $fatal(1, "lock loss event count %0d", losses_seen);
    if (cfo != 0 || sfo != 0 || lock) $fatal(1, "loops not cleared at lock loss");
    quality_low = 0;
    tracking = 0;
    model_sync = 0;
    recent_valid = '0;

    // Its first 16 tracked symbols have one refused phase in every four, so
    // no four good symbols come in a row
    notch_every = 4;
    notch_requests = 16;
    acquire(2 * SYMBOLS_PER_FRAME * 3 - 10, 0, 3);
    wait_kept(16);
    if (!lock) $fatal(1, "no lock behind a notch on every fourth symbol");
    wait_kept(134);

    // Reset in tracking, run held high, then a third acquisition with a 1/8 guard
    wait_cycles($urandom_range(3000, 100));
    rst_n <= 1'b0;
    wait_cycles(3);
    if (lock || cfo != 0 || sfo != 0 || win_start || acq_state != ACQ_COLD || frame_sync) begin
      $fatal(1, "state not cleared in reset");
    end
    tracking = 0;
    have_last = 0;
    model_sync = 0;
    recent_valid = '0;
    lock_model = 0;
    good_run = 0;
    bad_run = 0;
    clean_from = 0;
    // The raw window count restarts, so the old slip's raw tag comes round again
    slip_raw = -1;
    notch_loss_raw = -1;
    rst_n <= 1'b1;
    @(posedge clk);
    @(posedge clk);
    @(posedge clk);
    if (acq_state != ACQ_DETECT) $fatal(1, "acquisition did not restart after reset");
    resets_done++;

    // This acquisition and its first tracked symbols sit behind an echo at N/12
    echo_acquire = 1;
    acquire(2 * SYMBOLS_PER_FRAME * 7 - 8, 0, 2);
    wait_kept(10);
    echo_acquire = 0;
    if (echo_seen < 12) $fatal(1, "acquisition behind an echo not reached");
    wait_kept(90);

    // Refused phases in a row, as after a slip that is never found, end in a
    // lock loss
    if (!lock) $fatal(1, "no lock before the refused run");
    notch_every = 1;
    notch_requests = LOSS_SYMBOLS;
    wait_state(ACQ_DETECT, LOSS_SYMBOLS + 4);
    wait_cycles(4);
    if (losses_seen != 2) $fatal(1, "lock loss event count %0d", losses_seen);
    if (notch_requests != 0) $fatal(1, "lock lost with %0d refused symbols left", notch_requests);
    tracking = 0;
    model_sync = 0;
    recent_valid = '0;
    acquire(2 * SYMBOLS_PER_FRAME * 9 - 4, 0, 2);

    // A stall of 9 windows after the first kept symbol, before the trusted slope
    // is trained, which starts an epoch. Then a dropped window after each of the
    // next kept symbols, so the new epoch gathers its phases under drops.
    wait_kept(1);
    drop_requests = drop_requests + 9;
    wait_kept(1);
    if (ended_long_gaps < 1) $fatal(1, "a stall before the trusted slope was trained kept the epoch");
    for (int i = 0; i < 6; i++) begin
      drop_requests = drop_requests + 1;
      wait_kept(1);
    end
    wait_kept(34);

    // Third lock loss, then 8K with a 1/16 guard, sync on the inverted word
    quality_low = 1;
    wait_state(ACQ_DETECT, LOSS_SYMBOLS + 4);
    wait_cycles(4);
    if (losses_seen != 3) $fatal(1, "lock loss event count %0d", losses_seen);
    quality_low = 0;
    tracking = 0;
    model_sync = 0;
    recent_valid = '0;
    acquire(SYMBOLS_PER_FRAME * 17 - 6, 1, 1);
    wait_kept(25);
    if (syncs_inverse < 2) $fatal(1, "no sync in 8K");

    // A residual of 6,000 LSB of slope per period, within the rate limit of 8K,
    // then gaps of 8 tags over which the drift passes half a turn
    drift_rad = 6000.0 * 3.14159265358979 / 32768.0;
    wait_kept(30);
    gap_drift_check = 1;
    for (int i = 0; i < 8; i++) begin
      drop_requests = drop_requests + 7;
      wait_kept(3);
    end
    gap_drift_check = 0;
    drift_rad = 0.0;
    if (long_drift_gaps < 4) $fatal(1, "only %0d gaps beyond half a turn checked", long_drift_gaps);
    wait_kept(10);

    // An acquisition that cannot reach tracking restarts after 32 symbols
    meas_symbols = 8'd40;
    quality_low  = 1;
    wait_state(ACQ_DETECT, LOSS_SYMBOLS + 4);
    quality_low = 0;
    tracking = 0;
    det_valid = 1'b0;
    wait_cycles(period * SAMPLE_SPACING * 2);
    if (pending.size() != 0 || meas_busy) $fatal(1, "old windows still measured");
    det_valid = 1'b1;
    wait_state(ACQ_ALIGN, 1);
    timeout_start  = measured;
    timeout_losses = losses_seen;
    wait_state(ACQ_SFO, 8);
    wait_state(ACQ_DETECT, 40);
    wait_cycles(4);
    if (measured - timeout_start != ACQ_SYMBOLS_MAX || losses_seen != timeout_losses) begin
      $fatal(1, "acquisition gave up after %0d symbols", measured - timeout_start);
    end
    timeouts_seen++;

    $display("loops: %0d measured, %0d kept, %0d loop checks, %0d TPS frames, %0d gaps", measured,
             kept, pi_checks, frames_checked, gaps_seen);
    if (lock_checks < 300) $fatal(1, "only %0d lock checks", lock_checks);
    $display("loops: %0d common-phase and timing-ramp checks", cpe_ramp_checks);
    $display("loops: at most %0d sampling-loop updates after a load, KI_SHIFT %0d", sfo_updates_most,
             SFO_KI);
    if (sfo_updates_most < (1 << SFO_KI)) begin
      $fatal(1, "the sampling-loop gear never reached KI_SHIFT");
    end
    if (cpe_ramp_checks < 200) $fatal(1, "only %0d common-phase checks", cpe_ramp_checks);
    $display("loops: %0d symbols after a drop added their angles to the epoch", drop_sums);
    if (drop_sums < 1) $fatal(1, "no drop was carried by the common phase");
    $display("loops: %0d drops kept an epoch that had not yet carried all four phases", young_gaps);
    if (young_gaps < 1) $fatal(1, "no drop in an epoch without all four phases");
    $display("loops: %0d slips kept their epoch", slip_kept_epochs);
    if (slip_kept_epochs < 3) $fatal(1, "only %0d slips kept their epoch", slip_kept_epochs);
    $display("loops: %0d gaps of more than 8 windows kept the epoch, %0d ended it", kept_long_gaps,
             ended_long_gaps);
    $display("loops: %0d mixed delay steps moved the ramp by at most %0d, %0d gaps beyond half a turn of the slope kept the drift",
             step_ramp_checks, step_ramp_worst, long_drift_gaps);
    $display("loops: %0d slopes after a gap taken by the ramp beyond the one-period limit, %0d refused",
             ramp_gap_wide, ramp_gap_refused);
    if (ramp_gap_wide < 1 || ramp_gap_refused < 1) $fatal(1, "the ramp's gap limit not reached both ways");
    $display("loops: %0d branch symbols passed the ratio and failed the power floor", floor_blocks);
    if (floor_blocks < 5) $fatal(1, "the power floor was hardly reached");
    $display(
        "loops: %0d branch symbols passed the floor again under a sixteenth of the recent power that had blocked them",
        readmitted);
    if (readmitted < 3) $fatal(1, "no branch was taken back after a step down");
    $display(
        "loops: %0d branch symbols failed the floor under three quarters of the votes and left the recent power, %0d of them with the vote off",
        floor_held, floor_held_vote_off);
    if (floor_held_vote_off < 5) $fatal(1, "the floor was hardly reached with the vote off");
    $display("loops: %0d branch symbols passed the ratio and the floor and failed the vote",
             vote_blocks);
    if (vote_blocks < 5) $fatal(1, "the continual-pilot vote was hardly reached");
    $display("loops: %0d symbols behind an echo at N/12, %0d with a clear coherent correlation",
             echo_seen, coherent_clear_drawn);
    $display(
        "loops: slopes taken by the sampling loop %0d, refused as incoherent %0d, out of range %0d, held and dropped for the next symbol %0d",
        slope_taken, slope_incoherent, slope_out_of_range, slope_held_dropped);
    if (slope_incoherent < 20 || slope_out_of_range < 5 || slope_held_dropped < 10) begin
      $fatal(1, "the slope checks of the sampling loop were hardly reached");
    end
    $display("loops: %0d slips, %0d lock losses, sync %0d plain and %0d inverted, %0d window moves",
             slips_seen, losses_seen, syncs_plain, syncs_inverse, moves_seen);
    if (resets_done != 1 || timeouts_seen != 1 || pi_checks < 200 || frames_checked < 5 || syncs_plain == 0 || syncs_inverse == 0) begin
      $fatal(1, "test did not reach its coverage goals");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
