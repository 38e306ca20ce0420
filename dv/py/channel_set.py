"""Random channel set for the floating-point bounds, on fixed named seeds."""

from dataclasses import dataclass

import numpy as np

import dvbt

# Useful symbol time in seconds for an 8 MHz channel (elementary period 7/64 us)
USEFUL_TIME = {"2k": 2048 * 7e-6 / 64, "8k": 8192 * 7e-6 / 64}
MAX_DOPPLER_HZ = 100.0
SINUSOIDS = 8


@dataclass(frozen=True)
class ChannelCase:
    """One entry of the set. Delays are relative to the main path, in samples.

    A random entry draws its tap count from taps, its delays from the guard
    fraction range late and its pre-echoes from early, all from seed. The
    window is placed with the earliest path at delay zero unless wrap is set,
    in which case the main path is at zero and pre-echoes wrap to the end of
    the transform window.
    """

    name: str
    seed: int
    mode: str
    guard_divisor: int
    taps: tuple
    late: tuple = (0.0, 1.0)
    early: float = 0.0
    doppler_hz: tuple = (0.0, 0.0)
    profile: str = "uniform"
    fixed: tuple = ()
    wrap: bool = False


CASES = (
    ChannelCase("flat_8k", 101, "8k", 32, (1, 1)),
    ChannelCase("adjacent_8k", 102, "8k", 8, (3, 3),
                fixed=((0, 0.0), (1, -1.0), (40, -6.0))),
    ChannelCase("wrapped_pre_echo_8k", 103, "8k", 8, (3, 3), wrap=True,
                fixed=((0, 0.0), (-48, -3.0), (100, -10.0))),
    ChannelCase("guard_end_8k", 104, "8k", 4, (2, 2),
                fixed=((0, 0.0), (1946, -3.0))),
    ChannelCase("dense32_8k", 105, "8k", 4, (32, 32), late=(0.0, 0.9), profile="exponential"),
    ChannelCase("pre_echo_2k", 106, "2k", 4, (4, 8), late=(0.0, 0.7), early=0.25),
    ChannelCase("highway_8k", 107, "8k", 8, (6, 6), late=(0.0, 0.8), doppler_hz=(100.0, 100.0)),
    ChannelCase("highway_2k", 108, "2k", 4, (6, 6), late=(0.0, 0.8), early=0.2,
                doppler_hz=(100.0, 100.0)),
    ChannelCase("random_a", 201, "8k", 32, (1, 32), early=0.25, doppler_hz=(0.0, 100.0)),
    ChannelCase("random_b", 202, "8k", 16, (1, 32), early=0.25, doppler_hz=(0.0, 100.0)),
    ChannelCase("random_c", 203, "8k", 4, (1, 32), early=0.25, doppler_hz=(0.0, 100.0)),
    ChannelCase("random_d", 204, "2k", 32, (1, 32), early=0.25, doppler_hz=(0.0, 100.0)),
    ChannelCase("random_e", 205, "2k", 8, (1, 32), early=0.25, doppler_hz=(0.0, 100.0)),
    ChannelCase("random_f", 206, "2k", 4, (1, 32), early=0.25, doppler_hz=(0.0, 100.0)),
)

SNR_POINTS_DB = (10.0, 20.0, 25.0, 30.0)


def case(name):
    for entry in CASES:
        if entry.name == name:
            return entry
    raise KeyError(name)


@dataclass
class DrawnChannel:
    """A channel of the set: taps at relative delays, and the window shift that places it."""

    case: ChannelCase
    fft_size: int
    guard: int
    relative: np.ndarray
    channel: dvbt.Channel
    window_shift: int

    @property
    def doppler_hz(self):
        return self.channel.doppler / USEFUL_TIME[self.case.mode]

    def effective_delays(self):
        """Delays as the transform window sees them (negative ones wrap)."""
        return np.array(self.channel.delays) - self.window_shift

    def centre_delay(self):
        delays = self.effective_delays()
        return 0.5 * (delays.min() + delays.max())


def draw(entry):
    rng = np.random.default_rng(entry.seed)
    fft_size = dvbt.FFT_SIZE[entry.mode]
    guard = fft_size // entry.guard_divisor

    if entry.fixed:
        relative = np.array([d for d, _ in entry.fixed])
        powers_db = np.array([p for _, p in entry.fixed])
    else:
        count = int(rng.integers(entry.taps[0], entry.taps[1] + 1))
        low = -int(entry.early * guard)
        # Keep the whole span inside the guard
        high = max(min(int(entry.late[1] * guard), guard + low), 1)
        others = rng.choice(np.arange(low, high + 1)[np.arange(low, high + 1) != 0],
                            size=count - 1, replace=False)
        relative = np.concatenate([[0], np.sort(others)]).astype(int)
        if entry.profile == "exponential":
            # Power falls by 20 dB across the guard
            powers_db = -20.0 * np.abs(relative) / guard
        else:
            powers_db = np.concatenate([[0.0], rng.uniform(-20.0, 0.0, count - 1)])

    count = relative.size
    amplitude = 10.0 ** (powers_db / 20.0)
    amplitude /= np.sqrt(np.sum(amplitude ** 2))
    gains = amplitude * np.exp(1j * rng.uniform(0.0, 2.0 * np.pi, count))
    doppler_hz = float(rng.uniform(*entry.doppler_hz)) if entry.doppler_hz[1] > 0 else 0.0
    angles = rng.uniform(0.0, 2.0 * np.pi, (count, SINUSOIDS))
    phases = rng.uniform(0.0, 2.0 * np.pi, (count, SINUSOIDS))

    # Channel delays must be non-negative, so the earliest path goes to zero
    delays = relative - relative.min()
    main = -relative.min()
    shift = main if entry.wrap else 0
    channel = dvbt.Channel(fft_size=fft_size, delays=[int(d) for d in delays], gains=list(gains),
                           doppler=doppler_hz * USEFUL_TIME[entry.mode], angles=angles,
                           phases=phases)
    return DrawnChannel(entry, fft_size, guard, relative, channel, int(shift))


def table_rows():
    rows = []
    for entry in CASES:
        drawn = draw(entry)
        rows.append((entry.name, entry.seed, entry.mode, f"1/{entry.guard_divisor}",
                     drawn.relative.size, int(drawn.relative.min()), int(drawn.relative.max()),
                     round(drawn.doppler_hz, 1), "yes" if entry.wrap else "no"))
    return rows


if __name__ == "__main__":
    print("name seed mode guard taps earliest latest doppler_hz wrapped")
    for row in table_rows():
        print(" ".join(str(v) for v in row))


def true_response(drawn, window_start, bins):
    """Channel at the given FFT bins, with each tap averaged over the window."""
    times = window_start + np.arange(drawn.fft_size, dtype=float)
    gains = drawn.channel.tap_gains(times).mean(axis=1)
    delays = drawn.effective_delays()
    phase = -2j * np.pi * np.outer(bins, delays) / drawn.fft_size
    return np.exp(phase) @ gains


def receive(drawn, transmitter, count, snr_db, rng, domain="time"):
    """Received carriers of count symbols in carrier order (unit carrier reads 1).

    In the time domain the symbols go through the multipath with Doppler and the
    AWGN of dvbt.Channel, and every window is transformed by NumPy, so Doppler
    brings its own inter-carrier interference. In the frequency domain each
    carrier is multiplied by the window's true response and Gaussian noise is
    added, which is free of interference and lets pre-echoes wrap.
    Returns a list of (carriers, true response, transmitter record).
    """
    size = drawn.fft_size
    guard = transmitter.guard_length
    period = size + guard
    bins = transmitter.bins
    samples, records = transmitter.run(count)
    variance = 10.0 ** (-snr_db / 10.0)

    if domain == "time":
        drawn.channel.snr_db = snr_db
        received = drawn.channel.propagate(samples, rng)
        drawn.channel.snr_db = None

    out = []
    for index, record in enumerate(records):
        start = index * period + guard + drawn.window_shift
        truth = true_response(drawn, start, bins)
        if domain == "time":
            window = np.zeros(size, dtype=complex)
            piece = received[start:start + size]
            window[:piece.size] = piece
            carriers = np.fft.fft(window)[bins]
        else:
            noise = rng.standard_normal(bins.size) + 1j * rng.standard_normal(bins.size)
            carriers = truth * record.carriers + noise * np.sqrt(variance / 2.0)
        out.append((carriers, truth, record))
    return out
