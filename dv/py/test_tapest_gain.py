"""The generated interpolator-gain table against the float model's interpolator gain."""

import sys
from pathlib import Path

import numpy as np

sys.dont_write_bytecode = True
ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "scripts"))
sys.path.insert(0, str(Path(__file__).resolve().parent))
import float_model  # noqa: E402
import gen_tapest_gain  # noqa: E402

GRID_HALF_SPAN = {2048: 341, 8192: 1365}
SHIFT = {2048: 3, 8192: 5}
# Largest error of the corrected tap magnitude over the grid span, relative to the tap
ERROR_LIMIT_DB = -55.0


def corrected_gain(words, distance, size):
    """Gain times the inverse gain that the estimator applies, from the words as it reads them."""
    shift = SHIFT[size]
    word = min(distance >> shift, 63)
    inverse = words[word]
    if word < 63:
        step = distance & ((1 << shift) - 1)
        inverse += ((words[word + 1] - words[word]) * step + (1 << (shift - 1))) >> shift
    return float_model.interpolator_gain(distance, 3, size) * inverse / 16384.0


def test_lagrange_rows():
    table = gen_tapest_gain.lagrange_table()
    assert table[16:20] == [-1011, 12136, 6068, -809]
    assert table[0:4] == [16384, 0, 0, 0]


def test_words_at_bin_starts():
    words = gen_tapest_gain.gain_words(gen_tapest_gain.lagrange_table())
    # The generator works from the Q2.14 coefficients, whose rounding moves the gain by at
    # most four half-LSBs, 2^-13 in all, and the word rounds by half an LSB
    for k in range(44):
        gain = float_model.interpolator_gain(k * 32, 3, 8192)
        exact = 16384.0 / gain
        limit = exact * 2.0 ** -13 / (gain - 2.0 ** -13) + 0.5
        assert abs(words[k] - exact) <= limit, f"word {k}: {words[k]} against {exact:.2f}"
    assert words[0] == 16384
    assert words[63] == 65535


def test_correction_over_the_grid_span():
    words = gen_tapest_gain.gain_words(gen_tapest_gain.lagrange_table())
    for size, half in GRID_HALF_SPAN.items():
        errors = [abs(corrected_gain(words, d, size) - 1.0) for d in range(half + 1)]
        worst = 20.0 * np.log10(max(errors))
        print(f"N = {size}: worst corrected gain error {worst:.1f} dB at distance "
              f"{int(np.argmax(errors))}")
        assert worst <= ERROR_LIMIT_DB, f"N = {size}: {worst:.1f} dB"


if __name__ == "__main__":
    from checks import run_tests

    sys.exit(run_tests(globals()))
