# Tests that fail on the design as it stands; each stays in the suite and is
# listed in the README's known issues

# With many paths closer together than the 33-word kernel, the tap estimate of
# the float model of the specified search ends 5 to 11 dB worse than the
# interpolated estimate it replaces
KNOWN_FAIL += py_float_dense

# In two-dimensional mode the first symbols of an epoch hold pilots of later
# symbols, so with an echo that turns between symbols the first two output
# symbols after lock reach 8.6 and 12.8 dB against the 15 dB bound. Their own
# pilots alone would follow the turn but alias any echo beyond N/64 of the
# centre (make test-py_epoch_start), so holding is kept
KNOWN_FAIL += step_2k

# make long: rand_2k_b_taps_dd, the signal of rand_2k_b through the tap path,
# reads 10.01 dB against the float model's 10.83 dB on ideal reception, while
# it matches the float model on its own received carriers within 0.01 dB
KNOWN_FAIL += rand_2k_b_taps_dd

# The seed-1 path phases give both channels a notch 42 dB (place_pre_echo_2k)
# and 45 dB (place_close_2k) under their mean power, and the few carriers in
# it hold the symbols after the tap snapshot to 11.7 and 14.1 dB against the
# 15 dB bound. The same received carriers divided by the true channel go
# down to 12.97 and 14.73 dB on those symbols (float_place_pre_echo_2k and
# float_place_close_2k, then dv/py/record_limits.py). place_close_2k also
# carries the tap search's own error on its one-sample pair, 26 to 28 dB under
# the channel power without noise.
KNOWN_FAIL += place_pre_echo_2k place_close_2k

# make long: random channels whose output misses the float model on ideal
# reception by more than 0.5 dB. Guards of 64 and 128 samples take their
# timing from the peak of the guard correlation, which an echo can pull late.
# rand_2k_e (1/16, 32 paths, 96 Hz, 30.0 dB) reads 9.57 dB against
# 13.45 dB, with the received carriers 10.25 dB over the noise. rand_2k_g
# (1/16, 32 paths, 20.6 dB) reads 9.04 dB against 9.70 dB.
KNOWN_FAIL += rand_2k_e rand_2k_g

# The tap-list checks of the deep-fade run hold (three grid searches in the
# fade commit nothing, each is followed by the interpolation and no tap job,
# and all 29 outputs match the model), but the tap estimate reads 12.6 to
# 13.0 dB before the fade and 14.6 to 14.8 dB on three of the four symbols
# judged after it, against the 15 dB bound. The test runs TAP_CAP 8, which
# cannot hold its two paths (the -3 dB echo 28 samples late, -67.6 ppm)
# because each spreads over several taps. The float model on the run's own
# received carriers (float_tap_deep_fade_2k) reads 13.32 dB as the RTL does,
# with any ITER_CAP from 8 to 48, and 17.06 dB with TAP_CAP 12 to 32.
# tap_deep_fade_taps32_2k runs the same signal with TAP_CAP 32 and passes at
# seed 1, lowest symbol 16.80 dB.
KNOWN_FAIL += tap_deep_fade_2k

# make long: tap_far_path_8k puts its -3 dB echo exactly 2,048 samples after
# the main path, which the guard correlator reads as the guard of a 2K
# signal. The receiver first acquires it as 2K (four outputs of 1,512
# carriers), restarts, locks on 8K, and its snapshot holds eight taps from 18
# to 485 samples, none on a path, so the gain correction 1,024 samples from
# the centre is not reached. With the whole signal searched, the first two 8K
# outputs (tags 18 and 19) are sent symbols 13 and 14, but at -4.26 and
# 1.73 dB (best gain 0.35 and 0.57), and the run then fails its list check:
# the snapshot of tag 22 holds eight taps from 22 to 556 samples, none on a
# path. With a trough test in mode detection (withdrawn) it locked on 8K at
# once, and its tags still jumped by slips, its outputs read -11.7 to 1.9 dB
# and no snapshot tap sat on a path. By reasoning, an echo at N/4 gives each
# pilot-phase class its own channel gain, up to 15 dB apart against the
# pilots' 2.5 dB boost, so the pilot phase follows the channel (R6-M4).
# With the paths 2,040 samples apart (tap_far_path_2040_8k) the receiver
# locks on 8K, finds both paths and passes.
KNOWN_FAIL += tap_far_path_8k

# make long: in highway_1d_8k one output symbol of 16 (tag 17) reads 10.44 dB
# weighted MER against its bound of 10.76 dB. The channel of that symbol sits
# in a 5.4 dB fade and its own Doppler realization puts the ICI at -13.6 dB,
# 2.2 dB over the allowance of twice the Jakes mean (-15.8 dB). The output
# matches the model bit for bit, lock held, and no symbol was dropped.
KNOWN_FAIL += highway_1d_8k

# tap_iter_cap_2k (ITER_CAP 3, TAP_CAP 8, echo -3 dB 196 samples after the
# main path): every grid search stops at the iteration cap with taps at 16,
# 212 and 15, and every job and output matches the model, but the outputs
# read 13.97 to 14.41 dB against the 15 dB bound. Three taps do not hold the
# two paths. An earlier reading of this run saw a tap-vector write without
# the echo's tap: that write was the alias trial's vector (the list is armed,
# as 196 >= S - G = 171), compared with a model that did not yet have the
# trial.
KNOWN_FAIL += tap_iter_cap_2k

# alias_pre_echo_2k (2K 1/4, a -3 dB pre-echo 250 samples early): since the
# coarse timing comes from the rise of the guard correlation, the first
# window already opens close enough to the pre-echo that the grid search
# finds it at its own delay. The window then places it at MARGIN and the
# output reads 21.80 dB or better, bit-exact, but no trial is needed, so the
# test's check that a trial moved the list fails (14 trials kept the list).
KNOWN_FAIL += alias_pre_echo_2k

# make long: alias_pre_echo_8k (8K 1/4, a -3 dB transmitter 1,000 samples
# early) fails the same check as alias_pre_echo_2k. Its first window reaches
# the pre-echo, the list holds it at MARGIN and the main path at 1,024, and
# the output reads 21.86 dB or better, but none of its 11 trials moves the
# list. It passed before the rise timing, with one trial moving the list.
KNOWN_FAIL += alias_pre_echo_8k


# lock_level_sweep_2k acquires 30 dB below full scale, sweeps to full scale and
# back at 1.5 dB per symbol, and holds lock throughout with LOCK_CTRL at reset,
# all 61 outputs bit-exact against the model (seed 1). The MER check fails on
# the symbols where the ramp starts or ends (14.21, 14.44 and 14.95 dB against
# 15 dB), because time interpolation over four symbols cannot follow the bend.
# Symbols held at -30 dB read 15.16 to 15.89 dB, about 3 dB under those at full
# scale, which is the quantization of the 12-bit input at that level.
KNOWN_FAIL += lock_level_sweep_2k

# make long: highway_echo_1d_2k (2K 1/4, one-dimensional, taps and one decision-directed
# pass, six Rayleigh paths at 100 Hz from a -6 dB pre-echo 60 samples ahead
# to an echo 300 samples late, 25 dB SNR): lock holds over 70 output symbols
# with no drop, every output matches the model, and the float comparison
# passes (MSE 4.19 dB over the carrier noise in both, MER 11.46 dB in both).
# The weighted MER of 67 of the 70 symbols is under its bound from the
# symbol's own ICI and noise, by 0.7 to 4.5 dB (tag 29: 19.15 dB against
# 23.60 dB). The estimate error of the specified algorithm itself sits 4.2 dB
# over the carrier noise on this channel.
KNOWN_FAIL += highway_echo_1d_2k

# make long: highway_echo_1d_2k_2b, the channel of highway_echo_1d_2k on both
# branches with independent fading: lock holds over 70 output symbols with no
# drop and every output matches the model, but 66 of the 70 symbols miss
# their weighted MER bound by 0.2 to 9.3 dB (tag 44: 17.46 dB against
# 26.75 dB). Only the first symbols after lock (tags 4, 5, 7 and 9) reach it.
# The float model has one branch, so this run has no float comparison to
# tell the algorithm's loss from the combining's.
KNOWN_FAIL += highway_echo_1d_2k_2b
# On the tap path at high SNR the output points of one flat path carry a
# residual of the receiver near -26 dB of the signal, 4.39 dB over the AWGN
# at 30 dB and 1.82 dB at 25 dB against the sent points. The noise estimate
# follows that noise within 0.22 dB, as specified, and so reads 4.17, 4.13 and
# 1.71 dB over the AWGN against the 1 dB bound (make long for the last two)
KNOWN_FAIL += noise_2k_64qam_30 noise_2k_qpsk_30 noise_2k_64qam_25
# make float-set: rand_2k_a_30 (the 12 paths of rand_2k_a within 59 samples,
# 97.7 Hz, at 30 dB and 1/32) reads 13.08 dB against the float model's 13.61 dB
# on ideal reception, while RTL and float model agree within 0.01 dB on the
# received carriers. Ideal reception allows 4.5 dB of noise over the AWGN for
# the Doppler and the front end. The received carriers carry 3.3 to 3.9 dB up
# to tag 16 and 4.9 to 10.5 dB on tags 17 to 20, after the window offset moved
# from 3 to 19 and 32 samples with the 64-sample guard (dv/py/record_limits.py),
# so we take the loss to be the window placement's and not the arithmetic's.
KNOWN_FAIL += rand_2k_a_30
# fallback_none_2k sets both FALLBACK levels to 509, the rule of the tap
# estimator chapter at its 25 dB SNR. No grid search falls back, but all six
# decision-directed searches do (CNT_FALLBACK 6, as the model counts, every
# output bit-exact), so the rule does not hold for DD_LEVEL on this channel.
KNOWN_FAIL += fallback_none_2k
# make long: restart_false_acq_1d_taps_2k takes the 8K preamble, restarts
# without lock and locks on the 2K signal. All 6 outputs after the restart
# match the model bit for bit, but two miss the 15 dB bound (sent symbols 44
# and 47 at 14.80 and 14.87 dB, 14.80 to 16.38 dB in all, best-fit phase -1.9
# to -2.6 degrees, seed 1). The one-dimensional estimate with the tap search
# and an echo 1 sample late was not traced further.
KNOWN_FAIL += restart_false_acq_1d_taps_2k
# make long: restart_branch_fade_taps_2k_2b fades branch 1 out and back with
# the tap search on. Lock holds (CNT_LOSS 0) and all 39 outputs match the
# model bit for bit, but sent symbols 21 to 25 and 31 read 12.46 to 14.01 dB
# against the 15 dB bound, the others 18.04 to 25.44 dB (seed 1). The dip
# starts with branch 1 faded by 18 dB and was not traced further.
KNOWN_FAIL += restart_branch_fade_taps_2k_2b

# make float-set: rand_2k_e_20, rand_2k_e_20_1d and rand_2k_g_20 (the
# 1/16-guard channels of rand_2k_e and rand_2k_g at 20 dB, interpolated
# estimate) read 6.86 dB against 8.03 dB, 3.48 dB against 4.29 dB and 8.66 dB
# against 9.25 dB on ideal reception, with the received carriers 8.90, 10.12
# and 7.53 dB over the AWGN. RTL and float model agree within 0.01 dB on the
# received carriers, so the loss is the peak timing of the 1/16 guard, as for
# rand_2k_e and rand_2k_g above, not the arithmetic.
KNOWN_FAIL += rand_2k_e_20 rand_2k_e_20_1d rand_2k_g_20

# make float-set: rand_2k_c_20_1d (1/32 guard, interpolated estimate in one
# dimension) reads 9.63 dB against 10.64 dB on ideal reception, with the
# received carriers 7.65 dB over the AWGN, while RTL and float model agree
# within 0.01 dB. rand_2k_c_20 on the same channel in two dimensions passes
# (10.24 dB against 10.11 dB). The cause was not traced.
KNOWN_FAIL += rand_2k_c_20_1d

# fallback_1d_echo_2k (2K 1/4, 16-QAM, one-dimensional, -4 dB echo 254 samples
# late at seed 1, the drawn sampling offset, TAP_CAP 8, ITER_CAP 8, one sweep)
# keeps its taps beyond the own-pilot reach, as specified, and matches the
# model bit for bit, but reads 13.16 to 13.97 dB against the 15 dB bound, as it
# does with the fallback off. A path between samples spreads over several taps
# that these caps and one sweep do not hold. With both paths on whole samples
# it passes (fallback_1d_echo_whole_2k, 24.78 dB lowest). Not traced further.
KNOWN_FAIL += fallback_1d_echo_2k

# Behind a 0 dB echo at exactly N/12 at 30 dB SNR, phase_echo_notch_lock_30_2k
# counts no slip, locks 9.8 to 10.8 input symbols after detection against a
# bound of 17 and matches the model, but reads 17.1 to 22.8 dB weighted
# against 24 dB at seeds 1 to 3. A NumPy probe (not kept) of cubic
# interpolation on the third-carrier grid of this channel gives 24.15 dB
# without noise and about 21.4 dB with the pilot noise of 30 dB, so the bound
# of the SNR less 6 dB is not met by that estimator here. The RTL lies up to
# 4 dB under the noisy probe, which was not traced
KNOWN_FAIL += phase_echo_notch_lock_30_2k

# fallback_1d_near_2k (one-dimensional, a path at 28 to 32 samples and an echo
# 20 samples later, every search made to fall back): the first search after
# lock is judged against the centre that BACKOFF gives before any tap list
# (16), and its taps at 49 to 51 lie 33 to 35 samples from it, beyond the
# N/64 reach, so it keeps them. Its 8-tap one-sweep estimate of paths between
# samples reads 14.66 dB against the 15 dB bound (seed 1); the five later
# searches, judged against a centre of 39, fall back and read 23.78 to 24.89 dB.
# Every output matches the model
KNOWN_FAIL += fallback_1d_near_2k

# phase_echo_events_2k (2K 1/8, QPSK at 10 dB, a -1.5 dB echo at exactly N/12
# at 180 degrees, symbols lost and repeated upstream in turn): one slip is
# counted per event, but the first symbol after each event has its sent class
# in the echo's notch, is not clear, keeps the old phase and leaves against the
# old pilot map (8 outputs with 25 to 29% of their decisions right, seed 1,
# lock held). The slip follows on the next symbol
KNOWN_FAIL += phase_echo_events_2k

# delay_step_early_36_2k (2K 1/8, 16-QAM at 30 dB, the tap path, paths at 0
# and 11 samples, the channel 36 samples earlier late in a symbol): SFO stays
# within its bound and the outputs after the window followed read 28.51 dB on
# average, but the last one (tag 57) reads 27.80 dB against the bound of
# 27.94 dB, the lowest output before the step (28.35 dB) less three times their
# spread (seed 1). Every output matches the model. Whether the pilot noise of
# the two symbols the step mixes, which stays in the ramp, or the bound is the
# cause was not traced
KNOWN_FAIL += delay_step_early_36_2k
