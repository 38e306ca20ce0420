"""Dense clusters of paths: the specified tap search must not end worse than the interpolated estimate."""

import sys
from pathlib import Path

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))
from test_float_ghost_taps import compare  # noqa: E402


def test_cluster_2k_short_guard():
    # 24 paths between -16 and 48 samples
    compare("random_d", "noise")


def test_cluster_2k_eighth_guard():
    # 18 paths between -48 and 154 samples
    compare("random_e", "noise")


if __name__ == "__main__":
    from checks import run_tests

    sys.exit(run_tests(globals()))
