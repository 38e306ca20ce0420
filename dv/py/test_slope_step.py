"""Slope rule of the sampling loop against delay steps and real sampling offsets."""

import sys
from pathlib import Path

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))
import dvbt  # noqa: E402

CENTROID_DISTANCE = {"2k": 763, "8k": 3447}
MARGIN = 163
ECHO = ((1.0, 0), (10.0 ** (-9.0 / 20.0), 4))

# Loop rule: 16 Q > 7 P over the continual pilots, and the slope times its
# gain within +-2^24, with the sampling loop taking a slope only when the kept
# symbols before and after it pass too
QUALITY_NUM = 7
QUALITY_SHIFT = 4
RATE_LIMIT = 2 ** 24

# The steps of delay_step_62_2k come about 25 updates after the acquisition load, where
# the integral gear is floor(log2 k) = 4
GEAR = 4
PPM = 2 ** 30 * 1e-6

# A residual that the acquisition load can leave at 100 ppm: the load reads
# 7% high in 2K and 11% low in 8K, so we take 12 ppm
RESIDUAL_PPM = 12.0
LOWEST_SNR_DB = 10.0


def slope_gain(mode, guard_divisor):
    size = dvbt.FFT_SIZE[mode]
    period = size + size // guard_divisor
    return round(2 ** 22 * size / (period * CENTROID_DISTANCE[mode]))


class Transmitter:
    def __init__(self, mode, guard_divisor):
        self.mode = mode
        self.size = dvbt.FFT_SIZE[mode]
        self.guard = self.size // guard_divisor
        self.period = self.size + self.guard
        self.count = dvbt.CARRIERS[mode]
        self.centre = (self.count - 1) // 2
        self.continual, _ = dvbt.positions(mode)
        self.signs = 1.0 - 2.0 * dvbt.reference_prbs(self.count).astype(float)
        self.bins = (np.arange(self.count) - self.centre) % self.size

    def signal(self, rng, symbols):
        out = []
        carriers = np.arange(self.count)
        for n in range(symbols):
            values = (rng.choice([-1.0, 1.0], self.count) + 1j * rng.choice([-1.0, 1.0], self.count))
            values /= np.sqrt(2.0)
            scattered = carriers[(carriers - 3 * (n % 4)) % 12 == 0]
            for pilots in (scattered, self.continual):
                values[pilots] = dvbt.PILOT_AMPLITUDE * self.signs[pilots]
            spectrum = np.zeros(self.size, complex)
            spectrum[self.bins] = values
            time = np.fft.ifft(spectrum) * np.sqrt(self.size)
            out.append(np.concatenate([time[-self.guard:], time]))
        return np.concatenate(out)


def margin(tx):
    return min(MARGIN, tx.guard // 2)


def receive(tx, rng, symbols, snr_db, step=None, residual_ppm=0.0, paths=ECHO, doppler=(),
            window_margin=None, drift=None, follow=False, keep=None):
    """Slope angle (2^16 per turn) and continual-pilot agreement of each symbol after the first.

    step is (delay, sample) for a channel that comes delay samples later from
    that input sample on (earlier for a negative delay). With follow, the
    windows that start after the step follow it at once, and the pilots
    before such a move are turned by it, as the pilot unit does. A residual sampling offset
    is applied as the timing ramp it leaves, growing by one period's drift per
    symbol, or drift gives the timing of every symbol in samples. doppler
    gives each path's turn in cycles per symbol period. keep lists the
    windows that are measured, each slope taken against the one before.
    """
    sent = tx.signal(rng, symbols)
    received = np.zeros(len(sent) + 512, complex)
    samples = np.arange(len(sent))
    for index, (gain, delay) in enumerate(paths):
        turn = doppler[index] * samples / tx.period if doppler else 0.0
        received[delay:delay + len(sent)] += gain * np.exp(2j * np.pi * (rng.uniform() + turn)) * sent
    if step is not None:
        delay, sample = step
        moved = np.zeros_like(received)
        if delay > 0:
            moved[delay:] = received[:-delay]
        else:
            moved[:delay] = received[-delay:]
        received[sample:] = moved[sample:]
    noise = rng.standard_normal(len(received)) + 1j * rng.standard_normal(len(received))
    received += noise * np.sqrt(0.5 * 10.0 ** (-snr_db / 10.0))

    offsets = np.arange(tx.count) - tx.centre
    angles, coherent, previous = [], [], None
    opening = margin(tx) if window_margin is None else window_margin
    for n in (range(symbols) if keep is None else keep):
        start = n * tx.period + tx.guard - opening
        move = 0
        if follow and start >= step[1]:
            move = step[0]
            if start - tx.period < step[1]:
                previous = previous * np.exp(2j * np.pi * offsets[tx.continual] * move / tx.size)
        start += move
        carriers = np.fft.fft(received[start:start + tx.size])[tx.bins] / np.sqrt(tx.size)
        timing = residual_ppm * 1e-6 * tx.period * n if drift is None else drift[n]
        carriers = carriers * np.exp(-2j * np.pi * offsets * timing / tx.size)
        pilots = carriers[tx.continual]
        if previous is not None:
            z = pilots * np.conj(previous)
            upper = z[tx.continual > tx.centre].sum()
            lower = z[tx.continual < tx.centre].sum()
            angles.append(np.angle(upper * np.conj(lower)) / (2.0 * np.pi) * 65536.0)
            total = z.sum()
            quality = abs(total.real) + abs(total.imag)
            power = (abs(pilots) ** 2).sum() + (abs(previous) ** 2).sum()
            coherent.append((quality * 2 ** QUALITY_SHIFT) > QUALITY_NUM * power)
        previous = pilots
    return np.array(angles), np.array(coherent)


def usable(angles, coherent, gain):
    return coherent & (np.abs(angles * gain) < RATE_LIMIT)


def loop_takes(ok):
    taken = ok.copy()
    taken[:-1] &= ok[1:]
    taken[1:] &= ok[:-1]
    taken[0] = taken[-1] = False
    return taken


def step_kicks(mode, guard_divisor, delays, trials, seed):
    """Integrator moves of o_sfo at gear 4 over the symbols around one step, old and new rule."""
    rng = np.random.default_rng(seed)
    tx = Transmitter(mode, guard_divisor)
    gain = slope_gain(mode, guard_divisor)
    old, new, affected_in_range, affected_usable, affected = [], [], 0, 0, 0
    symbols = 6
    for _ in range(trials):
        delay = int(rng.integers(delays[0], delays[1] + 1))
        sample = 2 * tx.period + int(rng.integers(0, tx.period))
        angles, coherent = receive(tx, rng, symbols, 30.0, step=(delay, sample))
        rates = angles * gain / 256.0
        ok = usable(angles, coherent, gain)
        old.append(abs(rates.sum()) / 2 ** GEAR)
        new.append(abs(rates[loop_takes(ok)].sum()) / 2 ** GEAR)

        # Pairs whose two windows do not share one delay
        for pair in range(1, symbols):
            first = (pair - 1) * tx.period + tx.guard - margin(tx)
            last = pair * tx.period + tx.guard - margin(tx) + tx.size
            if first < sample <= last:
                affected += 1
                affected_in_range += abs(angles[pair - 1] * gain) < RATE_LIMIT
                affected_usable += ok[pair - 1]
    return np.array(old), np.array(new), (affected_in_range / affected, affected_usable / affected)


def report(case, old, new, share):
    print(f"{case}: o_sfo move at gear {GEAR}, old rule median {np.median(old):.0f} "
          f"max {old.max():.0f} LSB, new rule median {np.median(new):.0f} max {new.max():.0f} LSB; "
          f"of the slopes the step touches, the rate limit alone passes {100 * share[0]:.1f}% and "
          f"the timing ramp takes {100 * share[1]:.1f}%")


def test_step_2k():
    # The case of the delay-step tests: 2K 1/4, paths at 0 and 4 samples, steps of 62 to 119
    old, new, share = step_kicks("2k", 4, (62, 119), 1000, seed=1)
    report("2K 1/4, steps of 62 to 119 samples", old, new, share)
    assert np.median(old) > 5 * PPM, "the old rule should reproduce the kick"
    assert new.max() < 1.0 * PPM, "a step moved the sampling loop by 1 ppm or more"


def test_step_8k():
    old, new, share = step_kicks("8k", 4, (62, 476), 200, seed=2)
    report("8K 1/4, steps of 62 to 476 samples", old, new, share)
    assert new.max() < 1.0 * PPM, "a step moved the sampling loop by 1 ppm or more"


def test_tracking_at_lowest_snr():
    # A residual offset at the lowest SNR of the requirements must still reach
    # the loop: few slopes refused, and those taken still read the offset
    for mode, guard_divisor, trials in (("2k", 32, 20), ("2k", 4, 20), ("8k", 4, 6)):
        rng = np.random.default_rng(3)
        tx = Transmitter(mode, guard_divisor)
        gain = slope_gain(mode, guard_divisor)
        refused, taken_rates, total = 0, [], 0
        for trial in range(trials):
            sign = 1.0 if trial % 2 == 0 else -1.0
            angles, coherent = receive(tx, rng, 40, LOWEST_SNR_DB, residual_ppm=sign * RESIDUAL_PPM)
            taken = loop_takes(usable(angles, coherent, gain))
            refused += int((~taken[1:-1]).sum())
            total += len(taken) - 2
            taken_rates.extend(sign * angles[taken] * gain / 256.0 / PPM)
        mean = abs(np.mean(taken_rates))
        print(f"{mode} 1/{guard_divisor} at {LOWEST_SNR_DB:.0f} dB, {RESIDUAL_PPM:.0f} ppm: "
              f"{refused} of {total} slopes refused, taken slopes read {mean:.2f} ppm, "
              f"one symbol's slope scatters by {np.std(taken_rates):.2f} ppm")
        assert refused <= 0.01 * total, "more than 1% of real slopes refused"
        assert abs(mean - RESIDUAL_PPM) < 0.1 * RESIDUAL_PPM, "taken slopes do not read the offset"


def test_doppler_reach():
    # Two equal paths at plus and minus the Doppler frequency lower the pilots'
    # agreement by the channel's correlation from one symbol to the next. The
    # loop must take every slope up to 50 Hz in 8K 1/4 and 150 Hz in 2K 1/4 at
    # 30 dB. Beyond that it holds, which the printed shares show.
    paths = ((np.sqrt(0.5), 0), (np.sqrt(0.5), 3))
    for mode, reach, frequencies in (("2k", 150.0, (150.0, 250.0, 400.0)),
                                     ("8k", 50.0, (50.0, 72.0, 100.0))):
        tx = Transmitter(mode, 4)
        gain = slope_gain(mode, 4)
        duration = tx.period / (64e6 / 7.0)
        for frequency in frequencies:
            rng = np.random.default_rng(5)
            cycles = frequency * duration
            angles, coherent = receive(tx, rng, 30, 30.0, paths=paths, doppler=(cycles, -cycles))
            share = loop_takes(usable(angles, coherent, gain))[1:-1].mean()
            print(f"{mode} 1/4, two paths at +-{frequency:.0f} Hz: loop takes {100 * share:.0f}% of the slopes")
            if frequency <= reach:
                assert share == 1.0, f"slopes refused at {frequency:.0f} Hz"


if __name__ == "__main__":
    from checks import run_tests

    sys.exit(run_tests(globals()))
