"""Timing ramp against delay steps, a steady residual and long gaps between kept symbols."""

import sys
from pathlib import Path

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))
import dvbt  # noqa: E402
from test_slope_step import PPM, RATE_LIMIT, Transmitter, receive, slope_gain  # noqa: E402

INV_D = {"2k": 1374, "8k": 304}
CENTROID_DISTANCE = {"2k": 763, "8k": 3447}
RAMP_BITS = 28
TURN = 1 << 16
# The trusted slope follows the slopes that the sampling loop takes with a
# weight of 1/8, and keeps 3 bits below the angle's LSB
TRUST_SHIFT = 3
TRUST_HALF = 1 << (TRUST_SHIFT - 1)

# The two steps of the delay-step cases, with WIN_CTRL.MARGIN as the window margin
STEP_CASES = (
    ("2K 1/4, paths at 0 and 17, 43 samples later", "2k", 4, ((1.0, 0), (10.0 ** (-9.0 / 20.0), 17)), 43, 24),
    ("2K 1/8, paths at 0 and 11, 36 samples earlier", "2k", 8, ((1.0, 0), (10.0 ** (-6.0 / 20.0), 11)), -36, 21),
)

# Drift left in the ramp after a step, at most. 0.02 samples turn the 2K band
# by 0.030 rad RMS, 30 dB under the signal and 2 dB under the 28 dB that the
# first case reads before its step.
STEP_DRIFT_MAX = 0.02
LOWEST_SNR_DB = 10.0


def wrap16(value):
    return ((int(value) + TURN // 2) % TURN) - TURN // 2


def ramp_units(angle, mode):
    return (int(angle) * INV_D[mode] + 128) >> 8


def samples_of(ramp, mode):
    """Drift in samples that a ramp value stands for, the ramp taken as signed."""
    value = ((int(ramp) + (1 << (RAMP_BITS - 1))) % (1 << RAMP_BITS)) - (1 << (RAMP_BITS - 1))
    return -value * dvbt.FFT_SIZE[mode] / 2.0 ** RAMP_BITS


def in_range(angle, gain, periods):
    return -periods * RATE_LIMIT <= angle * gain < periods * RATE_LIMIT


def old_ramp(mode, gain, angles, coherent, periods):
    """A ramp that adds every usable slope at once, and clears after a tag step above 8."""
    ramp, out = 0, []
    for index, (angle, agree, step) in enumerate(zip(angles, coherent, periods)):
        angle = wrap16(round(angle))
        if index == 0 or step > 8:
            ramp = 0
        elif agree and in_range(angle, gain, step):
            ramp += ramp_units(angle, mode)
        out.append(ramp)
    return np.array(out)


class NewRamp:
    """The ramp as the loops chapter gives it: unwrap around the trusted slope, confirm one symbol late."""

    def __init__(self, mode, gain):
        self.mode, self.gain = mode, gain
        self.output = self.alternative = 0
        self.pending = False
        self.before = False
        self.trusted = 0
        self.loop_held = False
        self.loop_before = False
        self.last_angle = 0

    def kept(self, angle, agree, periods, new_epoch=False, clean=True):
        angle = wrap16(round(angle))
        predicted = (self.trusted * periods + TRUST_HALF) >> TRUST_SHIFT
        unwrapped = predicted + wrap16(angle - predicted)
        usable = agree and in_range(angle, self.gain, min(periods, 8))

        # The sampling loop takes the previous slope, which then becomes the trusted one
        if self.loop_held and usable:
            self.trusted += ((self.last_angle << TRUST_SHIFT) - self.trusted + TRUST_HALF) >> TRUST_SHIFT
        base = self.output if (self.pending and usable) else self.alternative
        use = clean and usable and self.before
        if new_epoch:
            self.output = self.alternative = 0
        elif not clean:
            self.output = self.alternative = base
        else:
            self.alternative = base + ramp_units(predicted, self.mode)
            self.output = base + ramp_units(unwrapped, self.mode) if use else self.alternative
        self.pending = use and not new_epoch
        self.loop_held = clean and periods == 1 and usable and self.loop_before and not new_epoch
        self.loop_before = usable
        self.before = usable or not clean
        self.last_angle = angle
        return self.output


def new_ramp(mode, gain, angles, coherent, periods):
    model = NewRamp(mode, gain)
    return np.array([model.kept(angle, agree, step, new_epoch=(index == 0))
                     for index, (angle, agree, step) in enumerate(zip(angles, coherent, periods))])


def step_runs(case, trials, seed, snr_db=30.0, symbols=12):
    """Drift in samples that each rule leaves in the ramp from the second symbol after the step on."""
    label, mode, divisor, paths, delay, window = case
    rng = np.random.default_rng(seed)
    tx = Transmitter(mode, divisor)
    gain = slope_gain(mode, divisor)
    old_worst, new_worst, old_moves, new_moves = [], [], [], []
    for _ in range(trials):
        sample = 4 * tx.period + int(rng.integers(0, tx.period))
        angles, coherent = receive(tx, rng, symbols, snr_db, step=(delay, sample), paths=paths,
                                   window_margin=window, follow=True)
        periods = np.ones(len(angles), int)
        # Symbol 5 (index 4 of the slopes) holds the step or follows it
        settled = slice(6, None)
        old = old_ramp(mode, gain, angles, coherent, periods)
        new = new_ramp(mode, gain, angles, coherent, periods)
        # The noise of each symbol's pilots moves its own ramp value only, so the
        # median over the settled symbols is the drift that stays
        old_worst.append(abs(np.median([samples_of(r, mode) for r in old[settled]])))
        new_worst.append(abs(np.median([samples_of(r, mode) for r in new[settled]])))
        old_moves.append(np.abs(np.diff(old)).max())
        new_moves.append(np.abs(np.diff(new[settled])).max())
    return np.array(old_worst), np.array(new_worst), np.array(old_moves), np.array(new_moves)


def test_delay_steps():
    # A step of the channel's delay is no sampling offset, so after it the ramp must read as before
    for number, case in enumerate(STEP_CASES):
        old, new, old_moves, new_moves = step_runs(case, 300, seed=20 + number)
        print(f"{case[0]}, 30 dB, 300 steps: drift left in the ramp, added at once median "
              f"{np.median(old):.4f} max {old.max():.4f} samples ({100 * np.mean(old > STEP_DRIFT_MAX):.0f}% "
              f"over {STEP_DRIFT_MAX}), confirmed median {np.median(new):.4f} max {new.max():.4f}; largest "
              f"move when added at once {old_moves.max():.0f}, confirmed after the step {new_moves.max():.0f} units")
        assert np.mean(old > STEP_DRIFT_MAX) > 0.05, "a ramp without confirmation should keep a wrong step now and then"
        assert new.max() < STEP_DRIFT_MAX, "a delay step left drift in the ramp"


def residual_errors(mode, divisor, ppm, snr_db, trials, seed):
    """Largest error of each rule against the true drift, in samples, with a steady residual."""
    rng = np.random.default_rng(seed)
    tx = Transmitter(mode, divisor)
    gain = slope_gain(mode, divisor)
    symbols = 30
    old_errors, new_errors = [], []
    for trial in range(trials):
        sign = 1.0 if trial % 2 == 0 else -1.0
        timing = sign * ppm * 1e-6 * tx.period * np.arange(symbols)
        angles, coherent = receive(tx, rng, symbols, snr_db, drift=timing)
        periods = np.ones(len(angles), int)
        truth = timing[1:] - timing[1]
        old = np.array([samples_of(r, mode) for r in old_ramp(mode, gain, angles, coherent, periods)])
        new = np.array([samples_of(r, mode) for r in new_ramp(mode, gain, angles, coherent, periods)])
        old_errors.append(np.abs(old - truth).max())
        new_errors.append(np.abs(new - truth).max())
    return np.array(old_errors), np.array(new_errors)


def test_steady_residual():
    # The acquisition residual must still be followed: 9.5 ppm as acq_8k left it at
    # 30 dB, and 12 ppm at the lowest SNR of the requirements
    for mode, divisor, ppm, snr_db, trials in (("8k", 4, 9.5, 30.0, 6), ("2k", 4, 9.5, 30.0, 20),
                                               ("8k", 4, 12.0, LOWEST_SNR_DB, 6),
                                               ("2k", 32, 12.0, LOWEST_SNR_DB, 20),
                                               ("2k", 4, 12.0, LOWEST_SNR_DB, 20)):
        old, new = residual_errors(mode, divisor, ppm, snr_db, trials, seed=30)
        print(f"{mode} 1/{divisor}, {ppm} ppm at {snr_db:.0f} dB over 29 symbols: ramp off the true drift by "
              f"at most {old.max():.4f} samples added at once and {new.max():.4f} confirmed")
        # Both rules carry the scale error of the slope metric, a few percent of the drift
        assert new.max() <= old.max() + 0.002, "the confirmed ramp follows a residual worse than one without confirmation"


def slope_noise():
    """Standard deviation of one symbol's slope angle at the lowest SNR, LSB of 2π/2^16."""
    rows = []
    for mode in ("2k", "8k"):
        for divisor in (32, 16, 8, 4):
            rng = np.random.default_rng(40)
            tx = Transmitter(mode, divisor)
            angles, _ = receive(tx, rng, 24 if mode == "2k" else 10, LOWEST_SNR_DB)
            rows.append((mode, divisor, float(np.std(angles))))
    return rows


def gap_runs(mode, divisor, ppm, snr_db, gap, trials, seed):
    """Ramp error after one gap of gap tags against the drift, and the drift, in samples."""
    rng = np.random.default_rng(seed)
    tx = Transmitter(mode, divisor)
    gain = slope_gain(mode, divisor)
    before_gap, after_gap = 24, 4
    errors, drifts = [], []
    for trial in range(trials):
        sign = 1.0 if trial % 2 == 0 else -1.0
        windows = np.concatenate([np.arange(before_gap), before_gap - 1 + gap + np.arange(after_gap)])
        timing = sign * ppm * 1e-6 * tx.period * np.arange(windows[-1] + 1)
        # Only the kept windows are measured, each slope against the last kept one
        angles, coherent = receive_kept(tx, rng, windows, snr_db, timing)
        periods = np.diff(windows)
        truth = timing[windows[1:]] - timing[windows[1]]
        new = np.array([samples_of(r, mode) for r in new_ramp(mode, gain, angles, coherent, periods)])
        errors.append(np.abs(new - truth)[before_gap - 1:].max())
        drifts.append(np.abs(truth[-1]))
    return np.array(errors), np.array(drifts)


def receive_kept(tx, rng, windows, snr_db, timing):
    angles, coherent = receive(tx, rng, int(windows[-1]) + 1, snr_db, drift=timing, keep=windows)
    return angles, coherent


def test_long_gaps():
    # Unwrapped around the trusted slope, a gap keeps the ramp right while the
    # drift that the trusted slope misses over the gap stays under half a turn
    for mode, divisor, sigma in [row for row in slope_noise()]:
        rate = sigma * slope_gain(mode, divisor) / 256.0 / PPM
        print(f"{mode} 1/{divisor} at {LOWEST_SNR_DB:.0f} dB: one slope scatters by {sigma:.0f} LSB of angle "
              f"({rate:.1f} ppm)")
    for mode, divisor, ppm, snr_db, gaps in (("2k", 4, 9.5, 30.0, (9, 80, 120)),
                                            ("8k", 4, 9.5, 30.0, (20, 40)),
                                            ("2k", 4, 2.0, LOWEST_SNR_DB, (9, 40))):
        half_turn = dvbt.FFT_SIZE[mode] / (2.0 * CENTROID_DISTANCE[mode])
        for gap in gaps:
            errors, drifts = gap_runs(mode, divisor, ppm, snr_db, gap, 4 if mode == "8k" else 8, seed=50 + gap)
            print(f"{mode} 1/{divisor}, {ppm} ppm at {snr_db:.0f} dB, gap of {gap} tags: drift up to "
                  f"{drifts.max():.2f} samples, the ramp off it by at most {errors.max():.4f} after the gap "
                  f"(half a turn of the slope is {half_turn:.2f} samples)")
            # The slope metric reads up to about a tenth off the drift, and each
            # symbol's noise moves its own ramp by up to 0.02 samples at 30 dB and
            # 0.12 at 10 dB, while a wrong turn would leave it twice half_turn off
            floor = 0.02 if snr_db >= 30.0 else 0.12
            assert np.all(errors < 0.2 * drifts + floor), "the ramp did not bridge the gap"
            assert np.all(errors < 0.5 * half_turn), "the ramp came close to a wrong turn"


if __name__ == "__main__":
    from checks import run_tests

    sys.exit(run_tests(globals()))
