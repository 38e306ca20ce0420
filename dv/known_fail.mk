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

# The tap list and the window of the long 8K late-echo run passed before the
# estimate-scale fix, when its output read 6.9 dB with a best-fit gain of
# 0.55. It has not been run since that fix.
KNOWN_FAIL += place_late_echo_8k

# The top-level model does not follow the one-dimensional tap values on the
# symbol's own pilots, so every tap-vector write of a one-dimensional tap-path
# run differs from it and the run stops before the float comparison
KNOWN_FAIL += float_2k_g8_highway_20_1d_taps float_2k_g8_highway_20_1d_taps_dd

# make long: rand_2k_b_taps_dd, the signal of rand_2k_b through the tap path,
# reads 10.01 dB against the float model's 10.83 dB on ideal reception, while
# it matches the float model on its own received carriers within 0.01 dB
KNOWN_FAIL += rand_2k_b_taps_dd

# With the seed-1 channel drawn since the testbench gained its float and
# diversity tests (carrier offset 5.176 carriers and new path phases), the
# symbols after the tap snapshot read 12.8 dB (place_pre_echo_2k) and
# 14.7 dB (place_close_2k) against the 15 dB bound, with a best-fit gain of
# 1.00. The same design passed the earlier draw, and place_pre_echo_2k passes
# at seeds 2 and 3. Forcing the timing ramp to 0 leaves 12.5 dB, so the ramp
# is not the cause, which is not found yet.
KNOWN_FAIL += place_pre_echo_2k place_close_2k

# make long: random channels whose output misses the float model on ideal
# reception by more than 0.5 dB. Guards of 64 and 128 samples take their
# timing from the peak of the guard correlation, which an echo can pull late.
# rand_2k_e (1/16, 32 paths, 96 Hz, 30.0 dB) reads 9.57 dB against
# 13.45 dB, with the received carriers 10.25 dB over the noise. rand_2k_g
# (1/16, 32 paths, 20.6 dB) reads 9.04 dB against 9.70 dB.
KNOWN_FAIL += rand_2k_e rand_2k_g
