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
