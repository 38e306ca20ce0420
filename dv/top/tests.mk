# Top-level tests, run by dv/top/tb_top.sv with +test=NAME
TOP_TESTS := regs_reset regs_tables regs_reset_traffic stop_no_signal input_pacing irq \
  regs_reset_2b regs_tables_2b stop_no_signal_2b input_pacing_2b \
  acq_2k acq_2k_g32 est_1d_invariant stop_running backpressure_drop slip_drop slip_insert \
  path1_2k_g32 path1_2k_g16 path1_2k_g8 path1_2k_g4 path2_2k_g32 path2_2k_g16 path2_2k_g8 \
  path2_2k_g4 step_2k step_2k_1d path2_2k_g8_2b tap_echo_2k \
  lock_loss lock_loss_guard mrc_2k_g8_2b dead_branch_2b reset_running reset_running_2b \
  regs_reset_traffic_2b echo_1d_2k place_close_2k place_pre_echo_2k place_guard_end_2k \
  place_taps32_2k place_union_2k_2b dd_echo_2k dd_no_tap_2k dd_echo_2k_2b mrc_fade_2k_g8_2b \
  snapshot_2b counters no_pilots no_pilots_reset lock_snr10 tap_window_move_2k tap_deep_fade_2k \
  highway_1d_2k mode_change_1d_2k \
  alias_pre_echo_2k tap_deep_fade_taps32_2k lock_forced_2k lock_forced_wrong_guard_2k \
  tap_iter_cap_2k tap_reject_2k tap_reject_near_2k tap_reject_g32_2k tap_lse_stop_2k tps_frame_2k \
  tps_frame_qpsk_2k alias_pre_echo_400_2k lock_forced_8k tps_rate_change_2k

# Longer than a CI test should be, run on their own
TOP_LONG_TESTS := acq_8k backpressure_drop_tps slip_drop_tps slip_insert_tps \
  path1_8k_g32 path1_8k_g16 path1_8k_g8 path1_8k_g4 path2_8k_g32 path2_8k_g16 path2_8k_g8 \
  path2_8k_g4 tps_ready dead_branch_long_2b mode_change_1d place_late_echo_8k place_centre_1d_2k \
  occupancy_8k occupancy_8k_1d mode_change tap_far_path_8k tap_mode_change place_drift_2k \
  occupancy_8k_2b occupancy_8k_1d_2b occupancy_frame_8k occupancy_frame_8k_1d occupancy_frame_8k_2b \
  occupancy_frame_8k_1d_2b \
  highway_1d_8k \
  alias_pre_echo_8k tap_far_path_2040_8k float_occupancy_8k

# Float-model comparison and constrained-random runs, judged after the run by
# dv/top/check.py: float_MODE_gGUARD_CHANNEL_SNR[_1d][_taps[_dd]] on the named
# channel set, rand_2k_NAME and rand_any_NAME on the seed that the name salts
# (with _taps[_dd] on the same signal), float_tap_echo_2k and
# float_tap_deep_fade_2k on the signals of tap_echo_2k and tap_deep_fade_2k,
# and float_place_NAME on the signal of place_NAME
FLOAT_CI_TESTS := float_2k_g8_echo_20 float_2k_g4_guardend_30 float_2k_g8_preecho_10 \
  float_2k_g16_highway_20_1d rand_2k_a rand_2k_b float_2k_g8_echo_20_taps_dd float_tap_echo_2k \
  float_tap_deep_fade_2k
TOP_TESTS += $(FLOAT_CI_TESTS)

FLOAT_CHANNELS := flat echo guardend preecho highway
FLOAT_SNRS := 10 20 30
FLOAT_LONG_TESTS := $(filter-out $(FLOAT_CI_TESTS), \
  $(foreach c,$(FLOAT_CHANNELS),$(foreach s,$(FLOAT_SNRS), \
    float_2k_g8_$(c)_$(s) float_2k_g8_$(c)_$(s)_1d))) \
  $(foreach c,$(FLOAT_CHANNELS),float_8k_g8_$(c)_20 float_8k_g8_$(c)_20_1d) \
  float_8k_g4_guardend_10 float_8k_g4_guardend_30 float_8k_g8_highway_10_1d \
  float_8k_g8_highway_30_1d \
  rand_2k_c rand_2k_d rand_2k_e rand_2k_f rand_2k_g rand_2k_h rand_any_a rand_any_b rand_any_c \
  rand_any_d
TOP_LONG_TESTS += $(FLOAT_LONG_TESTS)

# Tap-path runs of make long, besides the one in CI
FLOAT_TAP_TESTS := float_2k_g8_echo_20_taps float_2k_g8_preecho_20_taps \
  float_2k_g8_highway_20_1d_taps float_2k_g8_highway_20_1d_taps_dd float_2k_g8_echo_10_taps_dd \
  float_2k_g8_echo_30_taps_dd rand_2k_a_taps_dd rand_2k_b_taps_dd rand_2k_c_taps_dd \
  rand_2k_h_taps_dd float_8k_g8_echo_20_taps_dd float_place_close_2k float_place_pre_echo_2k
TOP_LONG_TESTS += $(FLOAT_TAP_TESTS)

# Restarts while the signal goes on
TOP_TESTS += restart_fade_2k restart_fade_1d_2k
# Restarts (cut, change of the transmitter, false first acquisition, one
# branch fading out and back) and lock against the input level
RESTART_CI_TESTS := restart_cut_2k restart_cut_1d_2k restart_cut_taps_2k restart_cut_1d_taps_2k \
  restart_mode_change_2k restart_false_acq_2k restart_no_lock_2k restart_branch_fade_2k_2b
LEVEL_CI_TESTS := level_sweep_2k level_rise_2k level_fade_frame_2k level_no_pilots_2k
TOP_TESTS += $(RESTART_CI_TESTS) $(LEVEL_CI_TESTS)
TOP_LONG_TESTS += restart_cut_8k restart_cut_1d_8k restart_cut_taps_8k restart_cut_1d_taps_8k \
  restart_mode_change_8k restart_false_acq_8k restart_branch_fade_8k_2b \
  restart_mode_change_1d_2k restart_mode_change_taps_2k restart_mode_change_1d_taps_2k \
  restart_false_acq_1d_2k restart_false_acq_taps_2k restart_false_acq_1d_taps_2k restart_no_lock_8k \
  restart_no_lock_1d_taps_2k \
  restart_branch_fade_taps_2k_2b \
  level_sweep_8k level_rise_8k level_fade_frame_8k level_no_pilots_8k

# Lock at every input level and never without pilots, and through a frame-long
# fade (over two minutes, so run on its own)
TOP_TESTS += lock_level_sweep_2k no_pilots_levels_2k
TOP_LONG_TESTS += lock_fade_frame_2k

# Highway Doppler through long echoes with the tap search and the
# decision-directed pass, and the alias trial on a pre-echo that comes after
# lock and on a real late echo that it must leave alone
# highway_echo_1d_2k takes about 10.5 minutes of CPU, so under the coverage build
# it passes the 900 s wall-clock limit of a CI test, and it runs in make long
TOP_TESTS += alias_after_lock_2k alias_after_lock_1d_2k alias_late_echo_2k
TOP_LONG_TESTS += highway_echo_1d_2k highway_echo_1d_8k highway_echo_1d_2k_2b alias_after_lock_8k \
  alias_after_lock_1d_8k alias_late_echo_8k
# Noise estimate against the AWGN and against the noise at the decision, one
# path in 2K, per constellation and SNR, on the tap path and (_interp) on the
# interpolated estimate. A tap-path run takes about two minutes of CPU, so CI
# takes the low end where the correction is largest, one high end and one
# interpolated run, and make long the rest.
NOISE_CI_TESTS := noise_2k_64qam_10 noise_2k_16qam_10 noise_2k_64qam_30 noise_2k_64qam_10_interp
NOISE_TESTS := $(foreach c,qpsk 16qam 64qam,$(foreach s,10 15 20 25 30,noise_2k_$(c)_$(s) \
  noise_2k_$(c)_$(s)_interp))
TOP_TESTS += $(NOISE_CI_TESTS)
TOP_LONG_TESTS += $(filter-out $(NOISE_CI_TESTS),$(NOISE_TESTS))
# Float-model bounds over the random channel set, run by make float-set and not
# by CI or make long: rand_MODE_NAME_SNR with the interpolated estimate and with
# the tap path and the decision-directed pass, each in two and in one dimension,
# on eight 2K channels at every SNR and on eight 8K channels at 10, 20 and 30 dB,
# channel by channel
FLOAT_SET_CHANNELS := a b c d e f g h
FLOAT_SET_ESTIMATES := 2d 1d 2d_taps_dd 1d_taps_dd
float_set_names = $(foreach c,$(FLOAT_SET_CHANNELS),$(foreach s,$(2),$(foreach e,$(FLOAT_SET_ESTIMATES), \
  $(subst _2d,,rand_$(1)_$(c)_$(s)_$(e)))))
FLOAT_SET_2K := $(call float_set_names,2k,10 15 20 25 30)
FLOAT_SET_8K := $(call float_set_names,8k,10 20 30)
FLOAT_SET_TESTS ?= $(FLOAT_SET_2K) $(FLOAT_SET_8K)

# Occupancy over a frame with CTRL.EST_MODE changed inside the run
TOP_LONG_TESTS += occupancy_frame_8k_mode_change
# Fallback of the tap estimate to the interpolated estimate, taken on every
# search, on the grid search only, and not at all at the level of the run's SNR
TOP_TESTS += fallback_2k fallback_grid_2k fallback_none_2k
# Lock of two paths at plus and minus the Doppler frequency in 8K 1/4, within
# and beyond the reach of the reset THRESH
TOP_LONG_TESTS += level_doppler_100_8k level_doppler_150_8k

# A tone on one continual pilot after a cut with the level restored, and from
# the start on a signal without pilots
TOP_TESTS += level_tone_cut_2k level_tone_start_2k

# The alias trial in one-dimensional mode on a real late echo, which no
# trial may move
TOP_TESTS += alias_late_echo_1d_2k

# A -3 dB echo near N/12 (171 samples in 2K, 683 in 8K) at the echo phase
# where the pilot-class energies of dv/py/test_phase_echo_n12.py slip most
TOP_TESTS += phase_echo_n12_2k
TOP_LONG_TESTS += phase_echo_n12_8k

# Writes whose access phase falls in reset
TOP_TESTS += regs_reset_write regs_reset_write_2b

# A level step of 13 dB at once, on the better of two branches, which must be
# combined again, and on one branch, which must hold lock
TOP_TESTS += branch_step_2k_2b level_fade_step_2k

# Channel earlier than BACKOFF
TOP_TESTS += early_step_2k_g8 early_step_2k_g4

# A decision-directed span that holds only part of the channel
TOP_TESTS += dd_span_2k dd_span_g4_2k dd_span_2k_2b

# Centre of the kept estimate
TOP_TESTS += fallback_centre_2k search_empty_centre_2k backoff_move_2k
TOP_LONG_TESTS += place_centre_2d_2k

# Old-epoch symbols after two and three windows dropped in a row
TOP_TESTS += epoch_drop_2k epoch_drop_2k_g16_2b

# Drops on the tap path
TOP_TESTS += tap_drop_slow_out_2k tap_drop_fast_in_2k tap_drop_fast_in_1d_2k tap_drop_fast_in_2k_2b

# Drops behind an echo beyond the own-pilot reach, on the tap path and at TAP_CAP 0,
# two slips that leave one symbol alone in its epoch behind the same echo, and a
# slip among the dropped windows at TAP_CAP 0
TOP_TESTS += far_echo_drop_205_2k far_echo_drop_155_2k far_echo_slip_205_2k far_echo_slip_drop_205_2k
# A symbol lost upstream, or the output stalled for 10.5 symbol periods, among dropped windows
# behind a far echo, on the tap path and at TAP_CAP 0, each judged on the next ten kept symbols.
# They run 9.0 and 11.6 million cycles, which passes the 900 s limit of a CI test under the
# coverage build on a loaded machine, so both run in make long.
TOP_LONG_TESTS += far_echo_loss_drop_199_2k far_echo_stall_drop_153_2k
# The same two channels at one sample in 12 cycles into an output that is always ready, one
# with the lost symbol, judged the same way at the same MER bound
TOP_TESTS += far_echo_loss_199_2k far_echo_steady_153_2k

# A narrow decision-directed span after a grid fallback
TOP_TESTS += dd_span_fallback_2k dd_span_fallback_2k_2b

# A tone left with the vote off
TOP_TESTS += level_tone_drop_2k

# One-dimensional fallback behind an echo beyond N/24 and within it
TOP_TESTS += fallback_1d_echo_2k fallback_1d_echo_whole_2k fallback_1d_near_2k
# QPSK paths 81 samples either side of the one-dimensional centre, where no search
# may fall back, and 20 either side, where all must, held to the MER before the write
TOP_TESTS += fallback_1d_reach_162_2k fallback_1d_reach_40_2k

# An echo at N/12 in two branches a quarter turn apart
TOP_TESTS += phase_echo_n12_turn_2k_2b

# Ports closed until the reset has reached every unit
TOP_TESTS += reset_ports reset_ports_2b

# A strong echo at exactly N/12 at 10 dB SNR, where the pilot phase must not slip
TOP_TESTS += phase_echo_low_snr_2k
# A -1.5 dB echo there with symbols lost and repeated upstream in turn, judged on
# one slip per event and a right pilot map at every output
TOP_TESTS += phase_echo_events_2k

# The same echo as strong as the main path at 10 and 30 dB SNR, which must
# also lock within a bound on input symbols after detection
TOP_TESTS += phase_echo_notch_lock_2k phase_echo_notch_lock_30_2k

# The whole channel 62 or 119 samples later in the middle of a symbol on the
# tap path, which must not move the sampling loop
TOP_TESTS += delay_step_62_2k delay_step_119_2k
# A channel 43 samples later in 2K 1/4 and 36 samples earlier in 2K 1/8, late in
# a record, whose outputs after the window followed must read as those before it
TOP_TESTS += delay_step_43_2k_g4 delay_step_early_36_2k
