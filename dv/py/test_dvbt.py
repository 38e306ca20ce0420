"""Independent checks of the NumPy DVB-T transmitter and channel (pytest or plain python)."""

import sys
from pathlib import Path

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))
import dvbt  # noqa: E402

# Values of ETSI EN 300 744 typed in for these checks (clauses 4.5.2, 4.5.3 and 4.6)
CONTINUAL_COUNT = {"2k": 45, "8k": 177}
TPS_COUNT = {"2k": 17, "8k": 68}
DATA_COUNT = {"2k": 1512, "8k": 6048}
CONTINUAL_SAMPLE = [0, 48, 54, 87, 141, 156, 192, 201, 255, 279, 282, 333, 3408, 6816]
TPS_SAMPLE = [34, 50, 209, 346, 413, 1687, 6799]
SYNC_WORD = [0, 0, 1, 1, 0, 1, 0, 1, 1, 1, 1, 0, 1, 1, 1, 0]


def demodulate(samples, start, mode, guard_divisor):
    """FFT of the useful part of the symbol whose guard starts at sample start, in carrier order."""
    size = dvbt.FFT_SIZE[mode]
    count = dvbt.CARRIERS[mode]
    guard = size // guard_divisor
    spectrum = np.fft.fft(samples[start + guard:start + guard + size])
    carriers = np.arange(count) - (count - 1) // 2
    return spectrum[carriers % size]


def prbs_by_recurrence(count):
    bits = [1] * 11
    while len(bits) < count:
        n = len(bits) - 11
        bits.append(bits[n + 2] ^ bits[n])
    return np.array(bits[:count])


def polynomial_remainder(bits, generator):
    value = int("".join(str(int(b)) for b in bits), 2)
    width = generator.bit_length()
    while value.bit_length() >= width:
        value ^= generator << (value.bit_length() - width)
    return value


def bch_parity_reflected(information):
    """BCH(127,113) parity by a bit-reversed register fed with 60 leading zeros."""
    register = 0
    for bit in [0] * 60 + [int(b) for b in information]:
        feedback = (bit ^ register) & 1
        register = (register >> 1) | (feedback << 13)
        for tap in (12, 11, 9, 8, 7, 5, 4):
            register ^= feedback << tap
    return [(register >> i) & 1 for i in range(14)]


def test_positions():
    continual, tps = dvbt.load_positions()
    assert len(continual) == CONTINUAL_COUNT["8k"] and len(tps) == TPS_COUNT["8k"]
    for mode in ("2k", "8k"):
        cp, tp = dvbt.positions(mode)
        assert len(cp) == CONTINUAL_COUNT[mode] and len(tp) == TPS_COUNT[mode]
    assert np.all(np.diff(continual) > 0) and np.all(np.diff(tps) > 0)
    assert np.all(continual % 3 == 0)
    assert not set(continual) & set(tps)
    assert set(CONTINUAL_SAMPLE) <= set(continual)
    assert set(TPS_SAMPLE) <= set(tps)
    assert np.all(tps % 3 != 0)


def test_prbs():
    bits = dvbt.reference_prbs(6817)
    assert np.array_equal(bits, prbs_by_recurrence(6817))
    assert np.all(bits[:11] == 1) and np.all(bits[11:20] == 0) and bits[20] == 1
    # period 2047 of a maximal-length 11-bit sequence
    assert np.array_equal(bits[:2047], bits[2047:4094])
    assert bits[:2047].sum() == 1024


def test_tps_bits():
    for frame in range(4):
        bits = dvbt.tps_bits(frame, "8k", 4, "16qam")
        sync = np.array(SYNC_WORD) ^ (frame % 2)
        assert np.array_equal(bits[1:17], sync)
        assert bits[23] * 2 + bits[24] == frame
        assert list(bits[36:40]) == [1, 1, 0, 1]
        assert polynomial_remainder(bits[1:], dvbt.BCH_GENERATOR) == 0
        assert [int(b) for b in bits[54:]] == bch_parity_reflected(bits[1:54])


def test_carrier_counts():
    for mode in ("2k", "8k"):
        tx = dvbt.Transmitter(mode, 32, "qpsk", first_symbol=0)
        count = dvbt.CARRIERS[mode]
        for symbol in range(8):
            record = tx.carriers(symbol)
            assert np.sum(record.kind == dvbt.KIND_DATA) == DATA_COUNT[mode]
            assert np.sum(record.kind == dvbt.KIND_TPS) == TPS_COUNT[mode]
            phase = symbol % 4
            scattered = np.arange(3 * phase, count, 12)
            assert np.all(np.isin(record.kind[scattered], [dvbt.KIND_SCATTERED, dvbt.KIND_CONTINUAL]))
            assert np.all(record.kind[dvbt.positions(mode)[0]] == dvbt.KIND_CONTINUAL)
            pilots = np.flatnonzero((record.kind == dvbt.KIND_SCATTERED) | (record.kind == dvbt.KIND_CONTINUAL))
            expected = set(scattered) | set(dvbt.positions(mode)[0])
            assert set(pilots) == expected


def test_demodulation():
    rng = np.random.default_rng(7)
    for mode, guard, constellation, first in (("2k", 4, "64qam", 64), ("8k", 32, "16qam", 135), ("2k", 16, "qpsk", 0)):
        tx = dvbt.Transmitter(mode, guard, constellation, dvbt.RandomSource(rng), first_symbol=first)
        samples, records = tx.run(7)
        size = dvbt.FFT_SIZE[mode]
        length = size + size // guard
        levels, divisor = dvbt.CONSTELLATIONS[constellation]
        prbs = prbs_by_recurrence(dvbt.CARRIERS[mode])
        cp, tps = dvbt.positions(mode)
        previous = None
        for n, record in enumerate(records):
            received = demodulate(samples, n * length, mode, guard)
            assert np.max(np.abs(received - record.carriers)) < 1e-9

            # pilots at 4/3 with the reference sign
            phase = record.symbol_in_frame % 4
            pilots = np.union1d(np.arange(3 * phase, dvbt.CARRIERS[mode], 12), cp)
            assert np.allclose(received[pilots], (4.0 / 3.0) * (1 - 2 * prbs[pilots]), atol=1e-9)

            # data slice back to the sent levels
            data = np.flatnonzero(record.kind == dvbt.KIND_DATA)
            sliced_i = np.clip(2 * np.floor(received[data].real * divisor / 2) + 1, 1 - levels, levels - 1)
            sliced_q = np.clip(2 * np.floor(received[data].imag * divisor / 2) + 1, 1 - levels, levels - 1)
            assert np.array_equal(sliced_i, record.data_levels[:, 0])
            assert np.array_equal(sliced_q, record.data_levels[:, 1])

            # TPS: absolute reference on the first symbol of a frame, then DBPSK
            if record.symbol_in_frame == 0:
                assert np.allclose(received[tps].real, 1 - 2 * prbs[tps], atol=1e-9)
            elif previous is not None:
                metric = np.sum((received[tps] * np.conj(previous[tps])).real)
                assert int(metric < 0) == record.tps_bit
            assert np.allclose(np.abs(received[tps]), 1.0)
            previous = received


def test_constellation_power():
    for constellation, (levels, divisor) in dvbt.CONSTELLATIONS.items():
        axis = np.arange(1 - levels, levels, 2)
        grid = axis[:, None] + 1j * axis[None, :]
        assert abs(np.mean(np.abs(grid / divisor) ** 2) - 1.0) < 1e-12


def test_cyclic_prefix():
    tx = dvbt.Transmitter("2k", 8, "64qam", dvbt.RandomSource(np.random.default_rng(3)))
    samples, _ = tx.run(4)
    size, guard = 2048, 256
    length = size + guard
    for n in range(4):
        start = n * length
        assert np.allclose(samples[start:start + guard], samples[start + size:start + length])

    # guard correlation peaks at the symbol starts
    products = samples[:-size] * np.conj(samples[size:])
    window = np.convolve(products, np.ones(guard), mode="valid")
    peak = int(np.argmax(np.abs(window[length:2 * length]))) + length
    assert peak == length


def test_upstream_drop_and_repeat():
    tx = dvbt.Transmitter("2k", 32, "qpsk", dvbt.RandomSource(np.random.default_rng(11)), first_symbol=10)
    samples, records = tx.run(5, dropped=(1,), repeated=(3,))
    length = 2048 + 64
    assert samples.size == 5 * length
    sent = [0, 2, 3, 3, 4]
    for n, position in enumerate(sent):
        received = demodulate(samples, n * length, "2k", 32)
        assert np.max(np.abs(received - records[position].carriers)) < 1e-9
    assert [r.index for r in records] == list(range(10, 15))


def test_static_channel():
    tx = dvbt.Transmitter("2k", 4, "16qam", dvbt.RandomSource(np.random.default_rng(4)))
    samples, records = tx.run(3)
    delays, gains = [0, 3, 100], [0.8, 0.3j, -0.2 + 0.1j]
    channel = dvbt.Channel(fft_size=2048, delays=delays, gains=gains)
    received = channel.propagate(samples)
    carriers = np.arange(1705) - 852
    response = sum(g * np.exp(-2j * np.pi * carriers * d / 2048) for g, d in zip(gains, delays))
    assert np.max(np.abs(channel.response(0.0)[carriers % 2048] - response)) < 1e-12
    length = 2048 + 512
    for n in (1, 2):
        y = demodulate(received, n * length, "2k", 4)
        assert np.max(np.abs(y - response * records[n].carriers)) < 1e-9


def test_carrier_offset():
    tx = dvbt.Transmitter("2k", 4, "qpsk", dvbt.RandomSource(np.random.default_rng(5)))
    samples, records = tx.run(2)
    channel = dvbt.Channel(fft_size=2048, cfo=3.0)
    received = channel.propagate(samples)
    spectrum = np.fft.fft(received[2560 + 512:2560 + 512 + 2048])
    carriers = (np.arange(1705) - 852 + 3) % 2048
    phase = np.exp(2j * np.pi * 3.0 * (2560 + 512) / 2048)
    assert np.max(np.abs(spectrum[carriers] - phase * records[1].carriers)) < 1e-9


def test_sampling_offset():
    """The resampler against the exact band-limited symbol, evaluated at the resampled instants."""
    tx = dvbt.Transmitter("2k", 4, "64qam", dvbt.RandomSource(np.random.default_rng(6)))
    samples, records = tx.run(3)
    channel = dvbt.Channel(fft_size=2048, ppm=80.0, start_time=0.37)
    received = channel.propagate(samples)
    times = 0.37 + np.arange(received.size) * (1.0 + 80e-6)
    length = 2560
    signed = np.arange(1705) - 852
    picked = np.flatnonzero((times > length + 600) & (times < 2 * length - 600))
    t = times[picked] - length - 512
    exact = np.exp(2j * np.pi * np.outer(t, signed) / 2048) @ records[1].carriers / 2048
    error = np.mean(np.abs(received[picked] - exact) ** 2) / np.mean(np.abs(exact) ** 2)
    assert 10 * np.log10(error) < -70.0


def test_noise_level():
    rng = np.random.default_rng(8)
    channel = dvbt.Channel(fft_size=8192, snr_db=20.0)
    zeros = np.zeros(200000, dtype=complex)
    noise = channel.propagate(zeros, rng)
    measured = np.mean(np.abs(noise) ** 2) * 8192
    assert abs(10 * np.log10(measured) + 20.0) < 0.05


def test_doppler():
    rng = np.random.default_rng(9)
    channel = dvbt.Channel(fft_size=2048, delays=[0], gains=[1.0], doppler=0.25,
                           angles=np.zeros((1, 1)), phases=np.zeros((1, 1)))
    gain = channel.tap_gains(np.arange(4096.0))[0]
    step = np.angle(gain[1:] * np.conj(gain[:-1]))
    assert np.allclose(step, 2 * np.pi * 0.25 / 2048)

    fading = dvbt.random_channel(rng, "8k", 8, max_taps=1, sinusoids=16)
    fading.doppler = 0.5
    gains = fading.tap_gains(np.arange(0.0, 8192.0 * 4000, 512.0))[0]
    assert abs(np.mean(np.abs(gains) ** 2) - np.abs(fading.gains[0]) ** 2) < 0.15


def test_corner_channels():
    for mode in ("2k", "8k"):
        for name in dvbt.CORNER_CHANNELS:
            channel = dvbt.corner_channel(name, mode)
            assert abs(sum(abs(g) ** 2 for g in channel.gains) - 1.0) < 1e-12
            assert min(channel.delays) >= 0
        size = dvbt.FFT_SIZE[mode]
        close = dvbt.corner_channel("close_echoes", mode).delays
        assert close[1] - close[0] == 1
        wrapped = dvbt.corner_channel("wrapped_pre_echo", mode).delays
        assert wrapped[1] < wrapped[0]
        long_echo = dvbt.corner_channel("long_echo", mode)
        assert size // 12 < long_echo.delays[1] - long_echo.delays[0] < size // 8
        assert long_echo.doppler > 0


def test_ref_scale():
    """A unit carrier, through the ADC and a forward FFT, scaled by 2^REF_SCALE reads 2^13."""
    tx = dvbt.Transmitter("8k", 32, "qpsk", dvbt.RandomSource(np.random.default_rng(10)))
    samples, records = tx.run(1)
    channel = dvbt.Channel(fft_size=8192)
    re, im = channel.adc(channel.propagate(samples))
    spectrum = np.fft.fft((re + 1j * im)[256:256 + 8192]) * 2.0 ** channel.ref_scale()
    carriers = (np.arange(6817) - 3408) % 8192
    error = spectrum[carriers] - 8192 * records[0].carriers
    assert channel.ref_scale() == -2
    # what remains is the ADC's rounding noise, 1/6 LSB^2 a sample, summed over 8192 samples
    assert abs(np.sqrt(np.mean(np.abs(error) ** 2)) - np.sqrt(8192 / 6.0) / 4.0) < 1.0


def test_adc():
    channel = dvbt.Channel(fft_size=2048, adc_gain=1.0)
    re, im = channel.adc(np.array([0.5 - 0.5j, -1.5 + 2.49j, 5000 - 5000j]))
    assert list(re) == [1, -1, 2047] and list(im) == [0, 2, -2048]


if __name__ == "__main__":
    from checks import run_tests

    sys.exit(run_tests(globals()))
