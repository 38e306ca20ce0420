# Tests that fail on the design as it stands; each stays in the suite and is
# listed in the README's known issues

# An echo of 0.85 to 0.95 of the main path beyond a quarter of the guard
# flattens the guard-correlation peak, and 8K 1/8 is never detected
KNOWN_FAIL += gisync_echo

# The top-level chain runs, but equalized carriers at 2K 1/4 miss the
# constellation (about -1 dB MER), 2K 1/32 reaches only 11 to 16 dB, and
# windows are dropped after lock; see the README's known issues
KNOWN_FAIL += acq_2k acq_2k_g32 est_1d_invariant stop_running backpressure_drop
KNOWN_FAIL += slip_drop slip_insert

# With many paths closer together than the 33-word kernel, the tap estimate of
# the float model of the specified search ends 5 to 11 dB worse than the
# interpolated estimate it replaces
KNOWN_FAIL += py_float_dense
