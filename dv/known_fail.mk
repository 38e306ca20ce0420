# Tests that fail on the design as it stands; each stays in the suite and is
# listed in the README's known issues

# An echo of 0.85 to 0.95 of the main path beyond a quarter of the guard
# flattens the guard-correlation peak, and 8K 1/8 is never detected
KNOWN_FAIL += gisync_echo
