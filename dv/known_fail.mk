# Tests that fail on the design as it stands; each stays in the suite and is
# listed in the README's known issues

# With many paths closer together than the 33-word kernel, the tap estimate of
# the float model of the specified search ends 5 to 11 dB worse than the
# interpolated estimate it replaces
KNOWN_FAIL += py_float_dense

# In two-dimensional mode the first symbols of an epoch hold pilots of later
# symbols, so with an echo that turns between symbols the first two output
# symbols after lock reach 8.7 and 13.0 dB against the 15 dB bound
KNOWN_FAIL += step_2k

# With one branch silent, its noise sum decays towards 1 while the live
# branch's stays put, so the weight of the live branch rounds towards 0. The
# output MER falls below the bound about 147 symbols after the branch went
# silent (16.7 dB against 17.3 dB) and every carrier reads 0 from 160 symbols
# on. The run stops earlier, at the model comparison, because the model gives
# no output from 53 symbols after the death (its equalizer job reports the
# data-delay carriers of branch 0 as not matching), which is not explained yet.
KNOWN_FAIL += dead_branch_long_2b

# Random channels whose output misses the float model on ideal reception by
# more than 0.5 dB, while the RTL matches the model bit for bit and the float
# model on its own received carriers to 0.01 dB. In rand_2k_b (1/4 guard,
# 28 paths over 501 samples, 26.8 dB) the window starts 80 samples after the
# earliest path, the received carriers carry interference 10.1 dB over the
# noise and the output reads 4.65 dB against 6.77 dB.
KNOWN_FAIL += rand_2k_b

# make long: rand_2k_d (1/32, 32 paths, 97 Hz, 12.6 dB) moves its window by
# about one sample every symbol and reads -3.32 dB against 4.96 dB. rand_2k_e
# (1/16, 32 paths, 96 Hz, 30.0 dB) starts its window 35 to 45 samples after
# the earliest path and reads 10.08 dB against 13.51 dB. rand_2k_g (1/16,
# 32 paths, 20.6 dB) starts it 24 samples after and reads 8.72 dB against
# 9.61 dB.
KNOWN_FAIL += rand_2k_d rand_2k_e rand_2k_g
