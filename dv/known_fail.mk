# Tests that fail on the design as it stands; each stays in the suite and is
# listed in the README's known issues

# An echo of 0.85 to 0.95 of the main path beyond a quarter of the guard
# flattens the guard-correlation peak, and 8K 1/8 is never detected
KNOWN_FAIL += gisync_echo

# In two-dimensional mode the first symbols of an epoch hold pilots of later
# symbols, so with an echo that turns between symbols the first two output
# symbols after lock reach 8.7 and 13.0 dB against the 15 dB bound
KNOWN_FAIL += step_2k
