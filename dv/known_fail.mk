# Tests that fail on the design as it stands; each stays in the suite and is
# listed in the README's known issues

# An echo of 0.85 to 0.95 of the main path beyond a quarter of the guard
# flattens the guard-correlation peak, and 8K 1/8 is never detected
KNOWN_FAIL += gisync_echo

# Output symbols miss the 15 dB MER bound against the transmitted points
# while the sampling offset sweeps the resampler fraction, because the cubic
# Lagrange kernel attenuates the band edge by up to 8.7 dB at a fraction of
# one half and the pilots cannot follow a response that changes from symbol
# to symbol. Every output symbol matches the bit-accurate model.
KNOWN_FAIL += acq_2k acq_2k_g32 stop_running slip_insert
KNOWN_FAIL += path1_2k_g32 path1_2k_g8 path1_2k_g4 path2_2k_g16 path2_2k_g8 path2_2k_g4
KNOWN_FAIL += path2_2k_g8_2b

# In two-dimensional mode the first symbols of an epoch hold pilots of later
# symbols, so with an echo that turns between symbols the first two output
# symbols after lock reach 8.7 and 13.0 dB
KNOWN_FAIL += step_2k
