"""Scattered-pilot phase behind an echo at N/12, class energies against the coherent rule.

An echo N/12 late gives every carrier of one scattered-pilot class the same
channel gain, different for each class, so a wrong class can hold more energy
than the boosted pilots of the sent one. The coherent rule correlates each class
with itself 12 carriers away, where only the pilots add up.
"""

import sys
import time
from pathlib import Path

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))
import channel_set  # noqa: E402
import dvbt  # noqa: E402
import phase_rules  # noqa: E402

SNR_DB = 25.0
ECHO_DBS = (-3.0, -6.0, -8.0, -10.0)
ECHO_DEGREES = np.arange(0, 360, 15)
SYMBOLS_PER_CASE = 8
TWELFTH = {"2k": 171, "8k": 683}
QUARTER = {"2k": 512, "8k": 2048}

DOPPLER_HZ = 100.0

FLAT_SYMBOLS = 50_000
FLAT_CHUNK = 5_000
FLAT_SNRS_DB = (0.0, 1.0)
SLIP_SNR_DB = 10.0

DENSE_CHANNELS = ("pre_echo_2k", "random_f", "highway_2k", "dense32_8k", "random_c", "highway_8k")
DENSE_SYMBOLS = 64


class Tally:
    """False slips and missed real slips of both rules over a set of symbols."""

    def __init__(self):
        self.symbols = 0
        self.counts = np.zeros((2, 2), dtype=np.int64)

    def add(self, old, new):
        self.symbols += old[0].size
        for row, (false_slips, missed) in enumerate((old, new)):
            self.counts[row] += (int(false_slips.sum()), int(missed.sum()))

    def old_false(self):
        return int(self.counts[0, 0])

    def new_false(self):
        return int(self.counts[1, 0])

    def old_missed(self):
        return int(self.counts[0, 1])

    def new_missed(self):
        return int(self.counts[1, 1])

    def line(self):
        return (f"false slips {self.old_false()} (energies) and {self.new_false()} (coherent), "
                f"sent class not clear {self.old_missed()} and {self.new_missed()}, of {self.symbols} symbols")


def echo_response(count, fft_size, delay, echo_db, degrees):
    """Main path and one echo delay samples late at degrees against the main path at carrier 0."""
    carriers = np.arange(count)
    amplitude = 10.0 ** (echo_db / 20.0)
    turn = np.exp(1j * (np.deg2rad(np.asarray(degrees, dtype=float))[:, None]
                        - 2.0 * np.pi * carriers[None, :] * delay / fft_size))
    return (1.0 + amplitude * turn) / np.hypot(1.0, amplitude)


def static_echo(rng, source, mode, delay, echo_db):
    """Every echo phase and sent pilot phase, SYMBOLS_PER_CASE each, with the slips per echo phase.

    The echo lies inside the guard, so each carrier is multiplied by the channel.
    """
    degrees = np.repeat(ECHO_DEGREES, 4 * SYMBOLS_PER_CASE)
    phases = np.tile(np.repeat(np.arange(4), SYMBOLS_PER_CASE), ECHO_DEGREES.size)
    channel = echo_response(source.count, dvbt.FFT_SIZE[mode], delay, echo_db, degrees)
    carriers = source.receive(rng, phases, channel, SNR_DB)
    old, new = phase_rules.both_rules(carriers, source.reference, phases)
    tally = Tally()
    tally.add(old, new)
    per_degree = [slips.reshape(ECHO_DEGREES.size, -1).sum(axis=1) for slips in (old[0], new[0])]
    return tally, per_degree


def two_branches(rng, source, mode, echo_db, turn_degrees):
    """Both branches take the same symbols with the echo N/12 late, in branch 1 turned further by turn_degrees.

    The loops sum the energies and correlations of both branches.
    """
    degrees = np.repeat(ECHO_DEGREES, 4 * SYMBOLS_PER_CASE)
    phases = np.tile(np.repeat(np.arange(4), SYMBOLS_PER_CASE), ECHO_DEGREES.size)
    sent = source.symbols(rng, phases)
    sigma = np.sqrt(10.0 ** (-SNR_DB / 10.0) / 2.0)
    energy = correlation = 0
    for branch_degrees in (degrees, degrees + turn_degrees):
        channel = echo_response(source.count, dvbt.FFT_SIZE[mode], TWELFTH[mode], echo_db, branch_degrees)
        noise = rng.standard_normal(sent.shape) + 1j * rng.standard_normal(sent.shape)
        branch_energy, branch_correlation = phase_rules.measure(sent * channel + sigma * noise, source.reference)
        energy = energy + branch_energy
        correlation = correlation + branch_correlation
    old = phase_rules.judge(*phase_rules.energy_rule(energy), phases)
    phase, clear, _ = phase_rules.coherent_rule(energy, correlation)
    tally = Tally()
    tally.add(old, phase_rules.judge(phase, clear, phases))
    return tally


def drifting_echo(rng, mode, delay, echo_db):
    """The echo turns at DOPPLER_HZ against the main path, through the time-domain channel with its ICI.

    Every sinusoid of a tap gets the same angle and phase, so the main path stays
    still and the echo is one carrier turning at the full Doppler frequency.
    """
    tally = Tally()
    fft_size = dvbt.FFT_SIZE[mode]
    sinusoids = channel_set.SINUSOIDS
    amplitude = 10.0 ** (echo_db / 20.0)
    norm = np.hypot(1.0, amplitude) * np.sqrt(sinusoids)
    for degrees in ECHO_DEGREES:
        transmitter = dvbt.Transmitter(mode=mode, guard_divisor=8, source=dvbt.RandomSource(rng),
                                       first_symbol=int(rng.integers(0, dvbt.SYMBOLS_PER_FRAME)))
        channel = dvbt.Channel(fft_size=fft_size, delays=[0, delay],
                               gains=[1.0 / norm, amplitude * np.exp(1j * np.deg2rad(degrees)) / norm],
                               doppler=DOPPLER_HZ * channel_set.USEFUL_TIME[mode],
                               angles=np.array([[np.pi / 2] * sinusoids, [0.0] * sinusoids]),
                               phases=np.zeros((2, sinusoids)), snr_db=SNR_DB)
        carriers, sent = windows(transmitter, channel, rng, 4 * SYMBOLS_PER_CASE)
        tally.add(*phase_rules.both_rules(carriers, transmitter.reference, sent))
    return tally


def windows(transmitter, channel, rng, count):
    """Received carriers of count symbols, each window placed right after its guard, and their phases."""
    samples, records = transmitter.run(count)
    received = channel.propagate(samples, rng)
    period = transmitter.fft_size + transmitter.guard_length
    rows = []
    for index in range(count):
        start = index * period + transmitter.guard_length
        rows.append(np.fft.fft(received[start:start + transmitter.fft_size])[transmitter.bins])
    sent = np.array([record.symbol_in_frame % 4 for record in records])
    return np.array(rows), sent


def dense(rng, name):
    """A channel of the random set, placed as its own entry says, through the time-domain channel."""
    drawn = channel_set.draw(channel_set.case(name))
    transmitter = dvbt.Transmitter(mode=drawn.case.mode, guard_divisor=drawn.case.guard_divisor,
                                   source=dvbt.RandomSource(rng))
    received = channel_set.receive(drawn, transmitter, DENSE_SYMBOLS, SNR_DB, rng)
    carriers = np.array([row[0] for row in received])
    sent = np.array([row[2].symbol_in_frame % 4 for row in received])
    tally = Tally()
    tally.add(*phase_rules.both_rules(carriers, transmitter.reference, sent))
    return drawn, tally


def long_pair(rng, source, mode, spacing, snr_db):
    """FLAT_SYMBOLS symbols behind two equal paths spacing samples apart, each at a random phase between them."""
    tally = Tally()
    for _ in range(FLAT_SYMBOLS // FLAT_CHUNK):
        phases = rng.integers(0, 4, FLAT_CHUNK)
        channel = echo_response(source.count, dvbt.FFT_SIZE[mode], spacing, 0.0, rng.uniform(0.0, 360.0, FLAT_CHUNK))
        carriers = source.receive(rng, phases, channel, snr_db)
        tally.add(*phase_rules.both_rules(carriers, source.reference, phases))
    return tally


def flat(rng, source, snr_db):
    """2K flat channel: false slips of both rules, and how often a real slip is found."""
    tally = Tally()
    for _ in range(FLAT_SYMBOLS // FLAT_CHUNK):
        phases = rng.integers(0, 4, FLAT_CHUNK)
        carriers = source.receive(rng, phases, np.ones((1, source.count)), snr_db)
        tally.add(*phase_rules.both_rules(carriers, source.reference, phases))
    return tally


def no_worse(failures, label, tally):
    if tally.new_false() > tally.old_false():
        failures.append(f"{label}: {tally.new_false()} false slips by the coherent rule, "
                        f"{tally.old_false()} by the energies")


def main():
    started = time.process_time()
    rng = np.random.default_rng(1)
    failures = []
    sources = {mode: phase_rules.SymbolSource(mode) for mode in ("2k", "8k")}

    # Without an echo both rules must be right and clear on every symbol, or the model is wrong
    for mode, source in sources.items():
        phases = np.repeat(np.arange(4), SYMBOLS_PER_CASE)
        carriers = source.receive(rng, phases, np.ones((1, source.count)), SNR_DB)
        old, new = phase_rules.both_rules(carriers, source.reference, phases)
        if old[1].any() or new[1].any():
            failures.append(f"{mode} without an echo, the sent class is not clear on every symbol")

    # Static echoes at N/12 and N/4
    energy_slipped = False
    for mode, source in sources.items():
        for delay in (TWELFTH[mode], QUARTER[mode]):
            for echo_db in ECHO_DBS:
                tally, per_degree = static_echo(rng, source, mode, delay, echo_db)
                print(f"{mode} echo {echo_db:.0f} dB {delay} samples late, {SNR_DB:.0f} dB SNR: {tally.line()}")
                for label, slips in zip(("energies", "coherent"), per_degree):
                    if slips.any():
                        print(f"  {label} false slips per echo phase (of {4 * SYMBOLS_PER_CASE}): "
                              + " ".join(f"{d}:{s}" for d, s in zip(ECHO_DEGREES, slips) if s))
                energy_slipped |= tally.old_false() > 0
                if tally.new_false():
                    failures.append(f"{mode} echo {echo_db:.0f} dB {delay} samples late: "
                                    f"{tally.new_false()} false slips by the coherent rule")
    # Two branches whose echoes are a quarter turn apart
    for mode, source in sources.items():
        for echo_db in ECHO_DBS:
            tally = two_branches(rng, source, mode, echo_db, 90.0)
            print(f"{mode} two branches, echo {echo_db:.0f} dB {TWELFTH[mode]} samples late, 90 degrees further "
                  f"in branch 1, {SNR_DB:.0f} dB SNR: {tally.line()}")
            energy_slipped |= tally.old_false() > 0
            if tally.new_false():
                failures.append(f"{mode} two branches, echo {echo_db:.0f} dB: "
                                f"{tally.new_false()} false slips by the coherent rule")
    if not energy_slipped:
        failures.append("the class energies take no false slip behind the echoes, so the model misses the fault")

    # Echo at N/12 turning against the main path
    for mode in ("8k", "2k"):
        for echo_db in ECHO_DBS:
            tally = drifting_echo(rng, mode, TWELFTH[mode], echo_db)
            label = f"{mode} echo {echo_db:.0f} dB {TWELFTH[mode]} samples late, {DOPPLER_HZ:.0f} Hz against the main path"
            print(f"{label}, {SNR_DB:.0f} dB SNR: {tally.line()}")
            no_worse(failures, label, tally)

    # Channels whose response decorrelates over 12 carriers
    for mode, source in sources.items():
        spacing = dvbt.FFT_SIZE[mode] / 24.0
        for second_db, what in ((0.0, "two equal paths"), (-3.0, "a -3 dB echo")):
            tally, _ = static_echo(rng, source, mode, spacing, second_db)
            label = f"{mode} {what} N/24 ({spacing:.2f} samples) apart"
            print(f"{label}, {SNR_DB:.0f} dB SNR: {tally.line()}")
            no_worse(failures, label, tally)
    # A data class that passes the floor by chance is the risk here, so the 2K pair runs longer
    spacing = dvbt.FFT_SIZE["2k"] / 24.0
    for snr_db in (SNR_DB, SLIP_SNR_DB):
        tally = long_pair(rng, sources["2k"], "2k", spacing, snr_db)
        label = f"2k two equal paths N/24 apart, random phase between them, {snr_db:.0f} dB SNR"
        print(f"{label}: {tally.line()}")
        no_worse(failures, label, tally)
    for name in DENSE_CHANNELS:
        drawn, tally = dense(rng, name)
        print(f"{name} ({drawn.case.mode} 1/{drawn.case.guard_divisor}, {drawn.relative.size} paths from "
              f"{drawn.relative.min()} to {drawn.relative.max()} samples, {drawn.doppler_hz:.1f} Hz), "
              f"{SNR_DB:.0f} dB SNR: {tally.line()}")
        no_worse(failures, name, tally)

    # Flat channel, false slips and the real slip
    for snr_db in FLAT_SNRS_DB:
        tally = flat(rng, sources["2k"], snr_db)
        print(f"2k flat {snr_db:.0f} dB SNR: {tally.line()}")
        no_worse(failures, f"2k flat {snr_db:.0f} dB", tally)
    tally = flat(rng, sources["2k"], SLIP_SNR_DB)
    print(f"2k flat {SLIP_SNR_DB:.0f} dB SNR, a real slip after one lost symbol: found by the energies on "
          f"{tally.symbols - tally.old_missed()} and by the coherent rule on {tally.symbols - tally.new_missed()} "
          f"of {tally.symbols}")
    if tally.new_missed() > tally.old_missed():
        failures.append("a real slip at 10 dB is found less often by the coherent rule than by the energies")

    print(f"CPU time {time.process_time() - started:.0f} s")
    for failure in failures:
        print(f"FAIL: {failure}")
    if failures:
        sys.exit(1)
    print("TEST PASSED")


if __name__ == "__main__":
    main()
