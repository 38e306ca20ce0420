# Tests that fail on the design as it stands; each stays in the suite and is
# listed in the README's known issues

# With many paths closer together than the 33-word kernel, the tap estimate of
# the float model of the specified search ends 5 to 11 dB worse than the
# interpolated estimate it replaces
KNOWN_FAIL += py_float_dense

# In two-dimensional mode the first symbols of an epoch hold pilots of later
# symbols, so with an echo that turns between symbols the first two output
# symbols after lock reach 8.7 and 13.1 dB against the 15 dB bound. Their own
# pilots alone would follow the turn but alias any echo beyond N/64 of the
# centre (make test-py_epoch_start), so holding is kept
KNOWN_FAIL += step_2k

# Random channels whose output misses the float model on ideal reception by
# more than 0.5 dB, while the RTL matches the model bit for bit and the float
# model on its own received carriers to 0.01 dB. In rand_2k_b (1/4 guard,
# 28 paths over 501 samples, 26.8 dB) the window starts 80 samples after the
# earliest path, the received carriers carry interference 10.1 dB over the
# noise and the output reads 4.65 dB against 6.77 dB.
KNOWN_FAIL += rand_2k_b

# make long: float_2k_g8_highway_20_1d_taps (one sweep, no decision-directed
# pass) loses lock after four output symbols at 9.9, 9.6, 8.7 and 7.5 dB
# against the transmitted points. After reacquisition the output matches no
# sent symbol (-4.4 dB), and the signal runs out with 8 of 16 symbols out.
# The model reported no mismatch on any job it processed before the stop.
KNOWN_FAIL += float_2k_g8_highway_20_1d_taps

# make long: rand_2k_b_taps_dd, the signal of rand_2k_b through the tap path,
# reads 10.01 dB against the float model's 10.83 dB on ideal reception, while
# it matches the float model on its own received carriers within 0.01 dB
KNOWN_FAIL += rand_2k_b_taps_dd

# The seed-1 path phases give both channels a notch 42 dB (place_pre_echo_2k)
# and 45 dB (place_close_2k) under their mean power, and the few carriers in
# it hold the symbols after the tap snapshot to 12.8 and 14.7 dB against the
# 15 dB bound. The same received carriers divided by the true channel go
# down to 12.97 and 14.73 dB on those symbols (float_place_pre_echo_2k and
# float_place_close_2k, then dv/py/record_limits.py). place_close_2k also
# carries the tap search's own error on its one-sample pair, 26 to 28 dB under
# the channel power without noise.
KNOWN_FAIL += place_pre_echo_2k place_close_2k

# make long: rand_2k_d (1/32, 32 paths, 97 Hz, 12.6 dB) moves its window by
# about one sample every symbol and reads -3.32 dB against 4.96 dB. rand_2k_e
# (1/16, 32 paths, 96 Hz, 30.0 dB) starts its window 35 to 45 samples after
# the earliest path and reads 10.08 dB against 13.51 dB. rand_2k_g (1/16,
# 32 paths, 20.6 dB) starts it 24 samples after and reads 8.72 dB against
# 9.61 dB.
KNOWN_FAIL += rand_2k_d rand_2k_e rand_2k_g

# The tap-list checks of the deep-fade run hold (three grid searches in the
# fade commit nothing, each is followed by the interpolation and no tap job,
# and all 29 outputs match the model), but its channel has the -3 dB echo 28
# samples after the main path, and the tap estimate reads 12.6 to 13.0 dB
# before the fade and 14.6 to 14.8 dB on three of the four symbols judged
# after it, against the 15 dB bound. The cause is not found yet. The echo lies
# beyond the kernel's 16 samples, where the main path's tail stays in the
# residual.
KNOWN_FAIL += tap_deep_fade_2k

# make long: tap_far_path_8k puts its -3 dB echo exactly 2,048 samples after
# the main path, which the guard correlator reads as the guard of a 2K
# signal. The receiver first acquires it as 2K (four outputs of 1,512
# carriers), restarts, locks on 8K, and then its outputs read -4.0 and -2.2 dB and its snapshot holds eight taps from 18 to
# 485 samples, none on a path, so the gain correction 1,024 samples from the
# centre is not reached
KNOWN_FAIL += tap_far_path_8k

# make long: the first run of tap_mode_change held its tap-list checks (the
# 2K snapshot after the restart lies in the 2K span, every tap job after it
# runs in 2K in the new epoch, the first 2K search is centred on BACKOFF, and
# all outputs match the model) but its 2K outputs read 11.0 to 12.1 dB,
# because the echo drawn for 8K lay 85 samples late, outside the 2K 1/32
# guard. The echo is now drawn inside the 2K guard, and the test has not been
# run since.
KNOWN_FAIL += tap_mode_change

# make long: in highway_1d_8k one output symbol of 16 (tag 17) reads 10.44 dB
# weighted MER against its bound of 10.76 dB. The channel of that symbol sits
# in a 5.4 dB fade and its own Doppler realization puts the ICI at -13.6 dB,
# 2.2 dB over the allowance of twice the Jakes mean (-15.8 dB). The output
# matches the model bit for bit, lock held, and no symbol was dropped.
KNOWN_FAIL += highway_1d_8k

# Cover points of dv/top/vb_cover.sv that no test of make test reaches. make
# coverage lists each as a known miss and does not fail on it.
# Every 8K top-level test is in make long.
KNOWN_MISS += cover_out_8k

# The frames latched in make test are those of tps_frame_2k (16-QAM, rate 1/2)
# and tps_frame_qpsk_2k (QPSK, rate 7/8). Every other constellation and rate
# would take another run of about 100 symbols.
KNOWN_MISS += cover_tps_64qam cover_tps_rate_2_3 cover_tps_rate_3_4 cover_tps_rate_5_6

# tap_iter_cap_2k (ITER_CAP 3, TAP_CAP 8, echo -3 dB 196 samples after the
# main path): every grid search stops at the iteration cap with taps at 16,
# 212 and 15, the snapshot holds the model's list and TAP_STAT0 its figures,
# but every tap-vector write puts (0, 0) at delay 212 where the model writes
# the echo's value, so 10 of 20 estimate reads differ from the model
KNOWN_FAIL += tap_iter_cap_2k

# tap_reject_2k and tap_reject_near_2k (1/4 guard): with the kernel centre
# under 2^15 every pick is rejected, every search stops at the iteration cap
# and the interpolated estimate is kept, all bit for bit as the model. The
# outputs still miss the 15 dB bound, from tag 4 on, at 13.05 dB with the echo
# 196 samples after the main path and 14.06 to 14.63 dB with it 24 samples
# after. The near run's outputs carry a gain of 1.10 against the sent points.
# We take the cause to be the grid centre without a list, 172 samples past
# BACKOFF in 1/4 guard, which puts both paths far from the interpolation
# centre, but this is not confirmed.
KNOWN_FAIL += tap_reject_2k tap_reject_near_2k
