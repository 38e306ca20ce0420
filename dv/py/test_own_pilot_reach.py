"""Reach of the one-dimensional own-pilot interpolation against the tap estimator's fallback reach."""

import re
import sys
from pathlib import Path

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))
import float_model as fm  # noqa: E402

ROOT = Path(__file__).resolve().parents[2]
SNR_DB = 30.0
TRIALS = 16
CENTRE = {"2k": 81, "8k": 324}
# Paths of the fallback case, 0.83 and 0.56 of a unit channel
AMPLITUDES = (0.83, 0.56)
# MER bound of the top-level datapath tests, and the margin that the
# interpolation must keep over it at 30 dB inside the reach
MER_BOUND_DB = 15.0
MARGIN_DB = 5.0


def design_reach():
    """REACH_2K and REACH_8K of the tap estimator package."""
    text = (ROOT / "rtl/tapest/vb_tapest_pkg.sv").read_text()
    reach = {}
    for mode in ("2k", "8k"):
        found = re.search(rf"localparam int REACH_{mode.upper()} = (\d+);", text)
        assert found, f"REACH_{mode.upper()} not found in vb_tapest_pkg.sv"
        reach[mode] = int(found.group(1))
    return reach


def pair_mer(mode, distance, snr_db, seed=1):
    """MER in dB of two paths distance samples either side of the centre, equalized
    with the own-pilot interpolation around that centre.

    Zero-forcing on the data carriers, noise on the boosted pilots at snr_db, the
    second path at a random phase per trial. The MER counts the estimate error and
    the channel's noise enhancement, both over |H|^2. snr_db None leaves out the noise.
    """
    rng = np.random.default_rng(seed)
    layout = fm.Layout(mode)
    centre = CENTRE[mode]
    amplitudes = np.array(AMPLITUDES) / np.hypot(*AMPLITUDES)
    variance = 0.0 if snr_db is None else 10.0 ** (-snr_db / 10.0)
    error = 0.0
    for trial in range(TRIALS):
        phase = trial % 4
        turn = np.exp(2j * np.pi * rng.uniform())
        truth = fm.taps_to_response([centre - distance, centre + distance],
                                    [amplitudes[0], amplitudes[1] * turn], layout)
        noise = rng.standard_normal(layout.count) + 1j * rng.standard_normal(layout.count)
        noise *= np.sqrt(variance / 2.0) * 0.75
        first = 3 * phase
        estimate = fm.frequency_interpolate((truth + noise)[first::12], 12, first, layout, centre)
        data = layout.data(phase)
        power = np.abs(truth[data]) ** 2
        error += np.mean(np.abs(estimate[data] - truth[data]) ** 2 / power)
        error += variance * np.mean(1.0 / power)
    return -10.0 * np.log10(error / TRIALS)


def sweep(mode, distances):
    print(f"{mode.upper()}, paths 0.83 and 0.56 either side of the centre:")
    print("  distance  noiseless  30 dB")
    results = {}
    for distance in distances:
        results[distance] = pair_mer(mode, distance, SNR_DB)
        print(f"  {distance:8d}  {pair_mer(mode, distance, None):9.1f}  {results[distance]:5.1f}")
    return results


def check_mode(mode):
    size = fm.dvbt.FFT_SIZE[mode]
    reach = design_reach()[mode]
    step = size // 2048
    inside = sorted(set(list(range(step, reach, 4 * step)) + [reach - 1]))
    beyond = [81 * step, -(-size // 24) - 1]
    results = sweep(mode, inside + [reach] + beyond)
    worst = min(inside, key=lambda d: results[d])
    assert results[worst] >= MER_BOUND_DB + MARGIN_DB, (
        f"{mode}: {results[worst]:.1f} dB at {worst} samples, inside the reach of {reach}")
    for distance in beyond:
        assert results[distance] < MER_BOUND_DB, (
            f"{mode}: {results[distance]:.1f} dB at {distance} samples, beyond the reach")


def test_reach_2k():
    check_mode("2k")


def test_reach_8k():
    check_mode("8k")


if __name__ == "__main__":
    from checks import run_tests

    sys.exit(run_tests(globals()))
