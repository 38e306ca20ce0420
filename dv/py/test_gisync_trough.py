"""Margins of the guard correlator's good and trough tests on the vb_gisync test signals."""

import sys
from pathlib import Path

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "unit" / "gisync"))
import gen  # noqa: E402

TROUGH = 1.0 / 16.0
GOOD = 3.0 / 8.0
TRIALS = 6
# Trough samples that every period of the right mode must hold, far under the measured count
TROUGH_MIN = 64
LAG_2K = 2048
FAR_ECHO_GAIN = 10.0 ** (-3.0 / 20.0)
# Share of good samples that the far echo may keep once its flat part is removed
GOOD_SHARE_MAX = 0.01


def ratios(x, lag, guard_len):
    """2|S|/E of the moving sums over guard_len, with the unit's max + 3/8 min magnitude."""
    product = x[lag:] * np.conj(x[:-lag])
    energy = np.abs(x[lag:]) ** 2 + np.abs(x[:-lag]) ** 2
    corr = np.concatenate([[0], np.cumsum(product)])
    power = np.concatenate([[0], np.cumsum(energy)])
    s = corr[guard_len:] - corr[:-guard_len]
    e = power[guard_len:] - power[:-guard_len]
    big = np.maximum(np.abs(s.real), np.abs(s.imag))
    small = np.minimum(np.abs(s.real), np.abs(s.imag))
    return 2.0 * (big + 0.375 * small) / e


def corrected(x, lag, guard_len):
    """2|S|/E after S loses the mean of S over the previous period, as in the unit, where the
    period sum is scaled by 1/N and by 1 - G/N + (G/N)^2 instead of divided by N + G."""
    product = x[lag:] * np.conj(x[:-lag])
    energy = np.abs(x[lag:]) ** 2 + np.abs(x[:-lag]) ** 2
    corr = np.concatenate([[0], np.cumsum(product)])
    power = np.concatenate([[0], np.cumsum(energy)])
    s = corr[guard_len:] - corr[:-guard_len]
    e = power[guard_len:] - power[:-guard_len]
    period = lag + guard_len
    share = guard_len / lag
    mean = np.zeros(len(s), dtype=complex)
    for k in range(1, len(s) // period + 1):
        mean[k * period:(k + 1) * period] = s[(k - 1) * period:k * period].sum() / lag * (1 - share + share**2)
    s = s - mean
    big = np.maximum(np.abs(s.real), np.abs(s.imag))
    small = np.minimum(np.abs(s.real), np.abs(s.imag))
    return 2.0 * (big + 0.375 * small) / e, period


def test_right_mode_has_trough():
    # An echo of 0.95 at the end of the guard widens the correlated part the most
    rng = np.random.default_rng(1)
    fewest = None
    for snr_db in (10.0, 30.0):
        for _ in range(TRIALS):
            for mode in (0, 1):
                for guard in range(4):
                    guard_len = gen.USEFUL[mode] // gen.GUARD_DIV[guard]
                    case = dict(mode=mode, guard=guard, force=0, delay=guard_len, gain=0.95, cfo=0.3)
                    rx, _, period = gen.build(rng, case, 1, snr_db)
                    r = ratios(rx[0], gen.USEFUL[mode], guard_len)
                    counts = [int(np.sum(r[k * period:(k + 1) * period] < TROUGH))
                              for k in range(len(r) // period)]
                    if fewest is None or min(counts) < fewest[0]:
                        fewest = (min(counts), mode, guard, snr_db)
    print(f"right mode: fewest trough samples in a period {fewest[0]} "
          f"({'8K' if fewest[1] else '2K'} 1/{gen.GUARD_DIV[fewest[2]]}, {fewest[3]:.0f} dB)")
    assert fewest[0] >= TROUGH_MIN, "a period of the right mode without enough trough samples"


def test_far_echo_has_no_trough():
    # 8K 1/4 with the -3 dB echo exactly 2,048 samples late, as in tap_far_path_8k
    rng = np.random.default_rng(2)
    case = dict(mode=1, guard=3, force=0, delay=LAG_2K, gain=FAR_ECHO_GAIN, cfo=0.3)
    for snr_db in (30.0, 20.0, 10.0):
        lowest = {}
        good = {}
        for _ in range(TRIALS):
            rx, _, _ = gen.build(rng, case, 1, snr_db)
            for guard in range(4):
                guard_len = gen.USEFUL[0] // gen.GUARD_DIV[guard]
                r = ratios(rx[0], LAG_2K, guard_len)
                lowest[guard_len] = min(lowest.get(guard_len, 1.0), float(r.min()))
                good[guard_len] = float(np.mean(r >= GOOD))
        print(f"far echo, {snr_db:.0f} dB: lowest 2|S|/E at lag 2,048 "
              + ", ".join(f"G {g} {v:.3f}" for g, v in sorted(lowest.items()))
              + "; share of good samples " + ", ".join(f"{v:.2f}" for _, v in sorted(good.items())))
        assert min(lowest.values()) >= TROUGH, "the flat correlation of the far echo dips under 1/16"


def test_far_echo_flat_part_removed():
    # After the mean is removed the flat correlation of the far echo no longer passes the good
    # test, so its few good samples fall at random places and the spacing test drops them
    rng = np.random.default_rng(4)
    case = dict(mode=1, guard=3, force=0, delay=LAG_2K, gain=FAR_ECHO_GAIN, cfo=0.3)
    for snr_db in (30.0, 10.0):
        share = {}
        for _ in range(TRIALS):
            rx, _, _ = gen.build(rng, case, 1, snr_db)
            for guard in range(4):
                guard_len = gen.USEFUL[0] // gen.GUARD_DIV[guard]
                fixed, period = corrected(rx[0], LAG_2K, guard_len)
                fixed = fixed[period:]
                share[guard_len] = max(share.get(guard_len, 0.0), float(np.mean(fixed >= GOOD)))
        print(f"far echo, {snr_db:.0f} dB: largest share of good samples at lag 2,048 after the mean "
              + ", ".join(f"G {g} {v:.4f}" for g, v in sorted(share.items())))
        assert max(share.values()) < GOOD_SHARE_MAX, "the far echo still passes the good test widely"


if __name__ == "__main__":
    from checks import run_tests

    sys.exit(run_tests(globals()))
