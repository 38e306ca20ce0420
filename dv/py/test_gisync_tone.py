"""Spur and DC offset against the guard correlator's good and trough tests, after the mean of the
previous period is removed, on the vb_gisync test signals."""

import sys
from pathlib import Path

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "unit" / "gisync"))
import gen  # noqa: E402
from test_gisync_trough import GOOD, TRIALS, TROUGH, corrected, ratios  # noqa: E402


def test_tone_keeps_trough_after_mean():
    # A spur or a DC offset at -6 dB leaves no trough in the raw sums of a quarter guard, but after
    # the mean is removed every period from the second on holds a trough and a good peak
    rng = np.random.default_rng(3)
    misses = []
    for mode in (0, 1):
        guard_len = gen.USEFUL[mode] // 4
        for tone_bin in (311.4, None):
            raw_blocks = 0
            raw_without = 0
            fewest = None
            lowest_peak = None
            without_peak = 0
            for _ in range(TRIALS if mode == 0 else 2):
                case = dict(mode=mode, guard=3, force=0, delay=guard_len // 2, gain=0.95, cfo=0.3,
                            tone_db=-6.0, tone_bin=tone_bin)
                rx, _, _ = gen.build(rng, case, 1, 10.0)
                raw = ratios(rx[0], gen.USEFUL[mode], guard_len)
                fixed, period = corrected(rx[0], gen.USEFUL[mode], guard_len)
                for k in range(1, len(fixed) // period):
                    block = slice(k * period, (k + 1) * period)
                    raw_blocks += 1
                    raw_without += int(raw[block].min() >= TROUGH)
                    count = int(np.sum(fixed[block] < TROUGH))
                    fewest = count if fewest is None else min(fewest, count)
                    top = float(fixed[block].max())
                    lowest_peak = top if lowest_peak is None else min(lowest_peak, top)
                    without_peak += int(top < GOOD)
            label = "dc" if tone_bin is None else f"spur at {tone_bin:+.1f}"
            print(f"{'8K' if mode else '2K'} 1/4, {label} at -6 dB: {raw_without} of {raw_blocks} raw "
                  f"periods without a trough; after the mean, fewest trough samples {fewest}, "
                  f"lowest peak {lowest_peak:.3f}, {without_peak} periods without a good peak")
            if raw_without <= raw_blocks // 2:
                misses.append(f"{label}: the raw sums keep a trough")
            if fewest < 1:
                misses.append(f"{label}: a period without a trough after the mean")
            if lowest_peak < GOOD:
                misses.append(f"{label}: a period without a good peak after the mean")
    assert not misses, "; ".join(misses)



if __name__ == "__main__":
    from checks import run_tests

    sys.exit(run_tests(globals()))
