"""DVB-T transmitter and channel in NumPy for the Vyborg-OFDM testbench."""

from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

POSITIONS = Path(__file__).resolve().parents[1] / "tests" / "cases" / "dvbt_positions.txt"

FFT_SIZE = {"2k": 2048, "8k": 8192}
CARRIERS = {"2k": 1705, "8k": 6817}
GUARD_DIVISORS = (32, 16, 8, 4)
SYMBOLS_PER_FRAME = 68
FRAMES_PER_SUPERFRAME = 4

# Points per axis and the divisor that gives unit average power
CONSTELLATIONS = {"qpsk": (2, np.sqrt(2.0)), "16qam": (4, np.sqrt(10.0)), "64qam": (8, np.sqrt(42.0))}

PILOT_AMPLITUDE = 4.0 / 3.0
CARRIER_SCALE_LOG2 = 13

# TPS fields (ETSI EN 300 744, clause 4.6.2)
# Sync word of frames 1 and 3 of a superframe, frames 2 and 4 send it inverted
TPS_SYNC_WORD = "0011010111101110"
TPS_LENGTH = "010111"
TPS_CONSTELLATION = {"qpsk": "00", "16qam": "01", "64qam": "10"}
TPS_CODE_RATE = {"1/2": "000", "2/3": "001", "3/4": "010", "5/6": "011", "7/8": "100"}
TPS_GUARD = {32: "00", 16: "01", 8: "10", 4: "11"}
TPS_MODE = {"2k": "00", "8k": "01"}

# BCH(67,53) generator, shortened from BCH(127,113): x^14+x^9+x^8+x^6+x^5+x^4+x^2+x+1
BCH_GENERATOR = (1 << 14) | (1 << 9) | (1 << 8) | (1 << 6) | (1 << 5) | (1 << 4) | (1 << 2) | (1 << 1) | 1

LCG_MULTIPLIER = 1103515245
LCG_INCREMENT = 12345
LCG_MASK = 0x7FFFFFFF


def load_positions(path=POSITIONS):
    continual, tps = [], []
    for line in Path(path).read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        kind, value = line.split()
        if kind == "cp":
            continual.append(int(value))
        elif kind == "tps":
            tps.append(int(value))
        else:
            raise ValueError(f"unknown line in {path}: {line}")
    return np.array(continual), np.array(tps)


def positions(mode, path=POSITIONS):
    continual, tps = load_positions(path)
    count = CARRIERS[mode]
    return continual[continual < count], tps[tps < count]


def reference_prbs(count):
    """w_k of clause 4.5.2: X^11 + X^2 + 1, all-ones start, first output bit for carrier 0."""
    register = [1] * 11
    bits = np.zeros(count, dtype=np.uint8)
    for k in range(count):
        bits[k] = register[10]
        feedback = register[10] ^ register[8]
        register = [feedback] + register[:10]
    return bits


def bch_parity(information):
    """Remainder of m(x) x^14 mod g(x), with s1 as the highest power; returns s54..s67."""
    remainder = 0
    for bit in information:
        top = ((remainder >> 13) & 1) ^ int(bit)
        remainder = (remainder << 1) & 0x3FFF
        if top:
            remainder ^= BCH_GENERATOR & 0x3FFF
    return [(remainder >> (13 - i)) & 1 for i in range(14)]


def tps_bits(frame, mode, guard_divisor, constellation, code_rate="2/3"):
    """The 68 TPS bits s0..s67 of frame number frame (0..3) of a superframe."""
    sync = TPS_SYNC_WORD if frame % 2 == 0 else "".join("1" if c == "0" else "0" for c in TPS_SYNC_WORD)
    text = (
        "0"
        + sync
        + TPS_LENGTH
        + format(frame % 4, "02b")
        + TPS_CONSTELLATION[constellation]
        + "000"
        + TPS_CODE_RATE[code_rate]
        + "000"
        + TPS_GUARD[guard_divisor]
        + TPS_MODE[mode]
        + "0" * 14
    )
    bits = [int(c) for c in text]
    assert len(bits) == 54
    bits += bch_parity(bits[1:54])
    return np.array(bits, dtype=np.uint8)


class PatternSource:
    """Deterministic carrier levels from a 31-bit LCG, shared with the SystemVerilog transmitter."""

    def __init__(self, seed=1):
        self.state = seed & LCG_MASK

    def draw(self, levels):
        self.state = (LCG_MULTIPLIER * self.state + LCG_INCREMENT) & LCG_MASK
        return (self.state >> 16) % levels

    def pairs(self, count, levels):
        values = np.empty((count, 2), dtype=np.int64)
        for n in range(count):
            values[n, 0] = self.draw(levels)
            values[n, 1] = self.draw(levels)
        return values


class RandomSource:
    def __init__(self, rng):
        self.rng = rng

    def pairs(self, count, levels):
        return self.rng.integers(0, levels, (count, 2))


@dataclass
class SymbolRecord:
    index: int
    symbol_in_frame: int
    frame: int
    carriers: np.ndarray
    kind: np.ndarray
    data_levels: np.ndarray
    tps_bit: int
    copies: int = 1


KIND_DATA, KIND_SCATTERED, KIND_CONTINUAL, KIND_TPS = 0, 1, 2, 3


class Transmitter:
    """DVB-T symbols of one mode, guard interval and constellation, starting at any symbol of a superframe."""

    def __init__(self, mode="8k", guard_divisor=32, constellation="64qam", source=None,
                 first_symbol=0, code_rate="2/3", positions_path=POSITIONS):
        self.mode = mode
        self.fft_size = FFT_SIZE[mode]
        self.carrier_count = CARRIERS[mode]
        self.guard_divisor = guard_divisor
        self.guard_length = self.fft_size // guard_divisor
        self.constellation = constellation
        self.levels, self.divisor = CONSTELLATIONS[constellation]
        self.source = source if source is not None else PatternSource()
        self.next_symbol = first_symbol
        self.continual, self.tps = positions(mode, positions_path)
        self.prbs = reference_prbs(self.carrier_count)
        self.reference = 1.0 - 2.0 * self.prbs
        self.tps_frames = [tps_bits(f, mode, guard_divisor, constellation, code_rate)
                           for f in range(FRAMES_PER_SUPERFRAME)]
        centre = (self.carrier_count - 1) // 2
        self.bins = (np.arange(self.carrier_count) - centre) % self.fft_size

    def carrier_kinds(self, symbol_in_frame):
        """Kind per carrier; a continual pilot on a scattered position counts as continual, as in vb_cmap."""
        kind = np.full(self.carrier_count, KIND_DATA, dtype=np.uint8)
        kind[3 * (symbol_in_frame % 4)::12] = KIND_SCATTERED
        kind[self.continual] = KIND_CONTINUAL
        kind[self.tps] = KIND_TPS
        return kind

    def tps_sign(self, frame, symbol_in_frame):
        bits = self.tps_frames[frame]
        flips = int(np.sum(bits[1:symbol_in_frame + 1]))
        return -1.0 if flips % 2 else 1.0

    def carriers(self, index):
        symbol_in_frame = index % SYMBOLS_PER_FRAME
        frame = (index // SYMBOLS_PER_FRAME) % FRAMES_PER_SUPERFRAME
        kind = self.carrier_kinds(symbol_in_frame)
        values = np.zeros(self.carrier_count, dtype=complex)

        pilots = kind != KIND_DATA
        pilots &= kind != KIND_TPS
        values[pilots] = PILOT_AMPLITUDE * self.reference[pilots]
        values[self.tps] = self.tps_sign(frame, symbol_in_frame) * self.reference[self.tps]

        data = np.flatnonzero(kind == KIND_DATA)
        levels = self.source.pairs(data.size, self.levels)
        amplitude = 2 * levels - (self.levels - 1)
        values[data] = (amplitude[:, 0] + 1j * amplitude[:, 1]) / self.divisor

        return SymbolRecord(index, symbol_in_frame, frame, values, kind, amplitude,
                            int(self.tps_frames[frame][symbol_in_frame]))

    def modulate(self, values):
        spectrum = np.zeros(self.fft_size, dtype=complex)
        spectrum[self.bins] = values
        useful = np.fft.ifft(spectrum)
        return np.concatenate([useful[-self.guard_length:], useful])

    def run(self, count, dropped=(), repeated=()):
        """count symbols; those at positions in dropped are lost upstream, those in repeated sent twice."""
        records, pieces = [], []
        for position in range(count):
            record = self.carriers(self.next_symbol)
            record.copies = 0 if position in dropped else 2 if position in repeated else 1
            records.append(record)
            samples = self.modulate(record.carriers)
            pieces.extend([samples] * record.copies)
            self.next_symbol += 1
        return np.concatenate(pieces), records


def kaiser_window(offset, half_length, beta):
    ratio = np.clip(offset / half_length, -1.0, 1.0)
    inside = np.abs(offset) < half_length
    return np.where(inside, np.i0(beta * np.sqrt(1.0 - ratio * ratio)) / np.i0(beta), 0.0)


@dataclass
class Channel:
    """Multipath with Doppler, sampling and carrier offset, AWGN and a 12-bit ADC.

    Delays are whole transmitter samples. Doppler is in carrier spacings (f_d Tu) and every
    fading tap is a sum of sinusoids. ppm > 0 means the receiver samples are further apart
    than the transmitter's. The carrier offset is in carrier spacings. snr_db is the carrier
    SNR, the power of a unit carrier through a unit channel over the noise power per FFT bin.
    """

    fft_size: int = 8192
    delays: list = field(default_factory=lambda: [0])
    gains: list = field(default_factory=lambda: [1.0 + 0.0j])
    doppler: float = 0.0
    angles: np.ndarray = None
    phases: np.ndarray = None
    cfo: float = 0.0
    cfo_phase: float = 0.0
    ppm: float = 0.0
    start_time: float = 0.0
    snr_db: float = None
    adc_gain: float = 2.0 ** 15
    adc_max: int = 2047
    adc_min: int = -2048
    resample_half: int = 16
    resample_beta: float = 8.0

    def tap_gains(self, times):
        gains = np.empty((len(self.delays), len(times)), dtype=complex)
        for tap, gain in enumerate(self.gains):
            if self.angles is None or self.doppler == 0.0:
                gains[tap] = gain
                continue
            step = 2.0 * np.pi * self.doppler / self.fft_size
            paths = np.exp(1j * (step * np.outer(np.cos(self.angles[tap]), times)
                                 + self.phases[tap][:, None]))
            gains[tap] = gain * paths.sum(axis=0) / np.sqrt(len(self.angles[tap]))
        return gains

    def multipath(self, samples):
        times = np.arange(samples.size, dtype=float)
        gains = self.tap_gains(times)
        out = np.zeros(samples.size, dtype=complex)
        for tap, delay in enumerate(self.delays):
            delayed = np.zeros(samples.size, dtype=complex)
            delayed[delay:] = samples[:samples.size - delay]
            out += gains[tap] * delayed
        return out

    def sample_times(self, count):
        return self.start_time + np.arange(count) * (1.0 + self.ppm * 1e-6)

    def resample(self, samples, times):
        if self.ppm == 0.0 and self.start_time == int(self.start_time):
            shift = int(self.start_time)
            out = np.zeros(times.size, dtype=complex)
            valid = (np.arange(times.size) + shift < samples.size)
            out[valid] = samples[np.arange(times.size)[valid] + shift]
            return out
        out = np.zeros(times.size, dtype=complex)
        base = np.floor(times).astype(np.int64)
        for offset in range(-self.resample_half + 1, self.resample_half + 1):
            index = base + offset
            distance = times - index
            weight = np.sinc(distance) * kaiser_window(distance, self.resample_half, self.resample_beta)
            valid = (index >= 0) & (index < samples.size)
            out[valid] += weight[valid] * samples[index[valid]]
        return out

    def count_out(self, count_in):
        return int(np.floor((count_in - 1 - self.start_time) / (1.0 + self.ppm * 1e-6))) + 1

    def propagate(self, samples, rng=None):
        """Everything ahead of the ADC, in units where a unit carrier reads 1 after np.fft.fft."""
        faded = self.multipath(samples)
        times = self.sample_times(self.count_out(samples.size))
        received = self.resample(faded, times)
        received *= np.exp(1j * (2.0 * np.pi * self.cfo * times / self.fft_size + self.cfo_phase))
        if self.snr_db is not None:
            if rng is None:
                raise ValueError("AWGN needs a generator")
            variance = 10.0 ** (-self.snr_db / 10.0) / self.fft_size
            noise = rng.standard_normal(received.size) + 1j * rng.standard_normal(received.size)
            received += noise * np.sqrt(variance / 2.0)
        return received

    def adc(self, received):
        scaled = received * self.adc_gain
        re = np.clip(np.floor(scaled.real + 0.5), self.adc_min, self.adc_max).astype(np.int64)
        im = np.clip(np.floor(scaled.imag + 0.5), self.adc_min, self.adc_max).astype(np.int64)
        return re, im

    def ref_scale(self):
        """REF_SCALE that brings a unit carrier to the carrier scale 2^13, for a power-of-two ADC gain."""
        exponent = int(round(np.log2(self.adc_gain)))
        if 2.0 ** exponent != self.adc_gain:
            raise ValueError("ADC gain is not a power of two")
        return CARRIER_SCALE_LOG2 - exponent

    def response(self, time):
        """Frequency response at transmitter time, per FFT bin, without the offsets."""
        gains = self.tap_gains(np.array([float(time)]))[:, 0]
        bins = np.arange(self.fft_size)
        return sum(g * np.exp(-2j * np.pi * bins * d / self.fft_size) for g, d in zip(gains, self.delays))


def random_channel(rng, mode="8k", guard_divisor=32, max_taps=6, max_doppler=0.08,
                   cfo_range=8.0, ppm_range=100.0, snr_range=(10.0, 30.0), pre_echo=True,
                   sinusoids=8):
    fft_size = FFT_SIZE[mode]
    guard = fft_size // guard_divisor
    count = int(rng.integers(1, max_taps + 1))
    relative = [0]
    powers_db = [0.0]
    for _ in range(count - 1):
        low = -guard // 4 if pre_echo else 1
        relative.append(int(rng.integers(low, guard)))
        powers_db.append(float(rng.uniform(-20.0, 0.0)))
    relative = np.array(relative)
    delays = relative - relative.min()
    amplitude = 10.0 ** (np.array(powers_db) / 20.0)
    amplitude /= np.sqrt(np.sum(amplitude ** 2))
    gains = amplitude * np.exp(1j * rng.uniform(0.0, 2.0 * np.pi, count))
    doppler = float(rng.uniform(0.0, max_doppler))
    angles = rng.uniform(0.0, 2.0 * np.pi, (count, sinusoids))
    phases = rng.uniform(0.0, 2.0 * np.pi, (count, sinusoids))
    return Channel(
        fft_size=fft_size,
        delays=[int(d) for d in delays],
        gains=list(gains),
        doppler=doppler,
        angles=angles,
        phases=phases,
        cfo=float(rng.uniform(-cfo_range, cfo_range)),
        cfo_phase=float(rng.uniform(0.0, 2.0 * np.pi)),
        ppm=float(rng.uniform(-ppm_range, ppm_range)),
        snr_db=float(rng.uniform(*snr_range)),
        adc_gain=2.0 ** (15 if mode == "8k" else 14),
    )


CORNER_CHANNELS = ("close_echoes", "wrapped_pre_echo", "long_echo", "late_echo")


def corner_channel(name, mode="8k"):
    """Fixed channels of the corner cases, with the main path at delay 64."""
    fft_size = FFT_SIZE[mode]
    doppler, sinusoids = 0.0, 0
    if name == "close_echoes":
        relative, powers_db = [0, 1, 40], [0.0, -1.0, -6.0]
    elif name == "wrapped_pre_echo":
        relative, powers_db = [0, -48, 100], [0.0, -3.0, -10.0]
    elif name == "long_echo":
        relative, powers_db = [0, 1000 * fft_size // 8192], [0.0, 0.0]
        doppler, sinusoids = 0.05, 8
    elif name == "late_echo":
        relative, powers_db = [0, 1500 * fft_size // 8192], [0.0, -3.0]
    else:
        raise ValueError(f"unknown corner channel {name}")
    count = len(relative)
    delays = [64 + r for r in relative]
    amplitude = 10.0 ** (np.array(powers_db) / 20.0)
    amplitude /= np.sqrt(np.sum(amplitude ** 2))
    phases = 2.0 * np.pi * np.arange(count) / (count + 1)
    angles = np.array([[2.0 * np.pi * (m + 0.5 * t) / max(sinusoids, 1) for m in range(sinusoids)]
                       for t in range(count)]).reshape(count, sinusoids)
    return Channel(
        fft_size=fft_size, delays=delays, gains=list(amplitude * np.exp(1j * phases)),
        doppler=doppler, angles=angles, phases=angles[:, ::-1].copy() if sinusoids else angles,
        adc_gain=2.0 ** (15 if mode == "8k" else 14),
    )


def random_transmitter(rng, mode=None, guard_divisor=None, constellation=None):
    mode = mode or str(rng.choice(["2k", "8k"]))
    guard_divisor = guard_divisor or int(rng.choice(GUARD_DIVISORS))
    constellation = constellation or str(rng.choice(list(CONSTELLATIONS)))
    first = int(rng.integers(0, SYMBOLS_PER_FRAME * FRAMES_PER_SUPERFRAME))
    return Transmitter(mode, guard_divisor, constellation, RandomSource(rng), first)
