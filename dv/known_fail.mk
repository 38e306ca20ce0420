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

# An echo at 0.9 of a 1/4 guard aliases on the 2K third-carrier grid centred
# on the main path. At 30 dB SNR the output reads -0.6 dB MER in the RTL, the
# float model on the same carriers and the float model on ideal reception
# alike, and no carrier is strong enough over the estimate error to judge the
# reliability against the truth.
KNOWN_FAIL += float_2k_g4_guardend_30

# 32 paths within 49 samples of a 1/32 guard at 97 Hz Doppler and 22.3 dB SNR:
# the window steps by one sample nearly every symbol, the received carriers
# carry interference 12 dB over the AWGN, and the output reads -4.2 dB MER
# against 10.1 dB for the float model on ideal reception of the same paths.
KNOWN_FAIL += rand_2k_a
