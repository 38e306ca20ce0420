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

# With one branch silent, its noise sum decays towards 1 while the live
# branch's stays put, so the weight of the live branch rounds towards 0. The
# output MER falls below the bound about 147 symbols after the branch went
# silent (16.7 dB against 17.3 dB) and every carrier reads 0 from 160 symbols
# on. The run stops earlier, at the model comparison, because the model gives
# no output from 53 symbols after the death (its equalizer job reports the
# data-delay carriers of branch 0 as not matching), which is not explained yet.
KNOWN_FAIL += dead_branch_long_2b
