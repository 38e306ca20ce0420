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

# In one-dimensional mode the echo 250 samples late is held at its own delay
# with the right power against the main path, but the tap-model estimate
# reaches the equalizer on the transform mantissa scale, about twice too
# large in this run. Every output symbol reads about 6 dB against the 15 dB
# bound, and 17.8 to 19.3 dB once a common gain of about 0.5 is fitted out.
KNOWN_FAIL += echo_1d_2k

# The tap lists and the window placement pass, but with the tap search on the
# output leaves at about half amplitude (best-fit gain 0.51 to 0.58), because
# the tap-model estimate reaches the equalizer off the carrier scale. The
# output symbols after the snapshot read 6.1 to 7.4 dB against the 15 dB
# bound, and 16 to 25 dB once the gain is fitted out. place_late_echo_8k is a
# long run, outside CI.
KNOWN_FAIL += place_guard_end_2k place_taps32_2k place_union_2k_2b place_late_echo_8k

# With TAP_CAP 8 the grid tap model of two paths at fractional delays
# (main path and a -3 dB echo 220 samples later, 2K 1/4) spreads each path
# over several taps and leaves the output at 11.6 to 12.0 dB against the
# 15 dB bound. The model matches bit for bit and the best-fit gain is 1.00 to
# 1.01, so the estimate scale is right and the loss lies in the tap model
KNOWN_FAIL += tap_echo_2k
