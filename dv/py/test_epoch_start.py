"""Held later pilots against the symbol's own pilots for the first symbols of an epoch."""

import sys
from pathlib import Path

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))
import float_model as fm  # noqa: E402

SNR_DB = 25.0
TRIALS = 4
SYMBOLS = 8


def first_symbols(mode, delay, echo_db, step_degrees, seed=1):
    """Output MER in dB of the first four symbols of an epoch, for holding and for own pilots.

    Two paths, the echo turning by step_degrees per symbol, boosted pilots with
    noise at SNR_DB, zero-forcing on the true data carriers. The MER counts the
    channel noise enhancement and the estimate error, both over |H|^2.
    """
    rng = np.random.default_rng(seed)
    layout = fm.Layout(mode)
    size = layout.fft_size
    main = 1.0
    echo = np.sqrt(10.0 ** (echo_db / 10.0))
    norm = 1.0 / np.hypot(main, echo)
    variance = 10.0 ** (-SNR_DB / 10.0)
    errors = {"hold": np.zeros(4), "own": np.zeros(4)}
    for _ in range(TRIALS):
        start = rng.uniform(0.0, 2.0 * np.pi)
        turn = np.exp(-2j * np.pi * layout.offsets * delay / size)
        channels = [norm * (main + echo * np.exp(1j * (start + np.deg2rad(step_degrees) * n)) * turn)
                    for n in range(SYMBOLS)]
        phases = [n % 4 for n in range(SYMBOLS)]
        ls = []
        for n in range(SYMBOLS):
            noise = (rng.standard_normal(layout.count) + 1j * rng.standard_normal(layout.count))
            noise *= np.sqrt(variance / 2.0) * 0.75
            values = np.full(layout.count, np.nan + 0j)
            own = layout.own_pilots(phases[n])
            values[own] = channels[n][own] + noise[own]
            ls.append(values)
        for target in range(4):
            data = layout.data(phases[target])
            truth = channels[target][data]
            # Only the target and the three symbols after it are stored when it leaves
            grid = fm.time_interpolate(ls[:target + 4], phases[:target + 4], target, layout)
            hold = fm.frequency_interpolate(grid, 3, 0, layout, 0)
            first = 3 * phases[target]
            own = fm.frequency_interpolate(ls[target][first::12], 12, first, layout, 0)
            for name, estimate in (("hold", hold), ("own", own)):
                error = np.mean(np.abs(estimate[data] - truth) ** 2 / np.abs(truth) ** 2)
                errors[name][target] += error + variance * np.mean(1.0 / np.abs(truth) ** 2)
    return {name: -10.0 * np.log10(value / TRIALS) for name, value in errors.items()}


def show(case, result):
    print(f"{case}: hold {' '.join(f'{v:.1f}' for v in result['hold'])}, "
          f"own pilots {' '.join(f'{v:.1f}' for v in result['own'])} dB")


def test_turning_short_echo():
    # An echo 26 samples late that turns 10 degrees per symbol (the step_2k
    # channel): holding loses the first symbol, own pilots keep it.
    result = first_symbols("2k", 26, -3.0, 10.0)
    show("2K, -3 dB at 26 samples, 10 degrees per symbol", result)
    assert result["hold"][0] < 12.0, "holding should lose the first symbol"
    assert min(result["own"]) > 17.0, "own pilots should follow a short turning echo"


def test_static_long_echo():
    # A static echo 76 samples late (the acq_2k channel), beyond N/64: own
    # pilots alias, holding is exact.
    result = first_symbols("2k", 76, -3.1, 0.0)
    show("2K, -3.1 dB at 76 samples, static", result)
    assert min(result["hold"]) > 17.0, "holding should be exact on a static channel"
    assert max(result["own"]) < 10.0, "own pilots should alias beyond N/64"


def test_static_8k_echo():
    # In 8K, N/64 is 128 samples, so an echo at 500 samples aliases there too
    result = first_symbols("8k", 500, -3.0, 0.0)
    show("8K, -3 dB at 500 samples, static", result)
    assert min(result["hold"]) > 17.0, "holding should be exact on a static channel"
    assert max(result["own"]) < 10.0, "own pilots should alias beyond N/64"


if __name__ == "__main__":
    from checks import run_tests

    sys.exit(run_tests(globals()))
