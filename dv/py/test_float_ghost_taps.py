"""The specified tap search must not end worse than the interpolated estimate it starts from."""

import sys
from pathlib import Path

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))
import test_float_model  # noqa: E402


def compare(name, registers):
    """Every symbol's H1 and H2 against H_interp, in dB of MSE over the carrier noise."""
    symbols, results, _, variance = test_float_model.run_case(name, "frequency", "2d", registers)
    worst = []
    for result in results[2:]:
        truth = symbols[result.target][1]
        mse = [10.0 * np.log10(np.mean(np.abs(h - truth) ** 2) / variance)
               for h in (result.h_interp, result.h1, result.h2)]
        print(f"{name} registers {registers} symbol {result.target}: interp {mse[0]:.1f} "
              f"H1 {mse[1]:.1f} H2 {mse[2]:.1f} dB, {len(result.first.delays)} taps, "
              f"stop {result.first.stop}")
        worst.append(max(mse[1], mse[2]) - mse[0])
    assert max(worst) <= 0.0, f"{name}: estimate {max(worst):.1f} dB worse than H_interp"


def test_single_path_noise_registers():
    # LSE threshold at 1.2 times the noise energy: the kernel tails keep the
    # LSE above it, and only the tail bound keeps them from being committed.
    compare("flat_8k", "noise")


def test_adjacent_echoes_tail_registers():
    # Paths one sample apart leave a residual that one re-estimation pass does
    # not remove, and its tails are caught by the bound alone.
    compare("adjacent_8k", "tail")


if __name__ == "__main__":
    from checks import run_tests

    sys.exit(run_tests(globals()))
