"""Pilot-phase decision in tracking: false slips behind a strong echo at N/12, and real slips found at once.

Behind an echo of about the main path's power exactly N/12 late, the sent class
can lie in a notch, fall under the coherent floor, and leave the class
energies, which follow the channel's gain per class, to pick a wrong class. The
loops refuse an energy winner that holds four times the energy of the weakest
class. A real slip must still be found on the first symbol after it, so we
count that too, with the rule of the loops before and after the refusal on the
same received symbols. Behind such an echo near antiphase one symbol in four is
refused, and lock must still set soon after tracking starts. A symbol lost or
repeated upstream whose first symbol has the sent class in the notch must
never take a third phase.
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

SNR_DB = 10.0
STRONG_ECHO_DBS = (-1.8, -1.2)
STRONG_ECHO_SYMBOLS = 20_000
SLIP_SYMBOLS = 4_000
DENSE_CHANNELS = ("pre_echo_2k", "random_f", "highway_2k", "dense32_8k", "random_c", "highway_8k")
DENSE_RUNS = 4
DENSE_SYMBOLS = 64
DOPPLER_HZ = 100.0

# A slip by one is a dropped symbol, by three an inserted one
SLIP_STEPS = (1, 2, 3)

# Lock behind an echo exactly N/12 late whose phase puts class 0 at or near antiphase
LOCK_SYMBOLS = 4
LOCK_WITHIN = LOCK_SYMBOLS + 4
NOTCH_DBS = (0.0, -0.5, -1.2)
NOTCH_DEGREES = (180.0, 175.0, 170.0)
NOTCH_SNRS = (10.0, 20.0, 30.0)
NOTCH_DRAWS = 40
NOTCH_SYMBOLS = 60

# A symbol lost or repeated upstream, with the sent class within 45 degrees of
# the notch of an echo of -1.60 to -1.49 dB exactly N/12 late, QPSK at 10 dB SNR
EVENT_ECHO_DBS = (-1.60, -1.49)
EVENT_SYMBOLS = 20_000
EVENT_FIRST_RIGHT = 0.72


class Count:
    """False slips and bad symbols with the expected class sent, and real slips found on their first symbol."""

    def __init__(self):
        self.symbols = 0
        self.false_slips = np.zeros(2, dtype=np.int64)
        self.bad = np.zeros(2, dtype=np.int64)
        self.found = np.zeros(2, dtype=np.int64)
        self.wrong_step = np.zeros(2, dtype=np.int64)
        self.acquired_wrong = np.zeros(2, dtype=np.int64)
        self.acquired_right = np.zeros(2, dtype=np.int64)

    def add(self, energy, correlation, sent):
        self.symbols += sent.size
        for row, rule in enumerate((old_rule, new_rule)):
            phase, clear = rule(energy, correlation, sent)
            self.false_slips[row] += int(np.sum((phase != sent) & clear))
            self.bad[row] += int(np.sum((phase != sent) & ~clear))
            for step in SLIP_STEPS:
                expected = (sent - step) % 4
                phase, clear = rule(energy, correlation, expected)
                self.found[row] += int(np.sum((phase == sent) & clear))
                self.wrong_step[row] += int(np.sum((phase != sent) & (phase != expected) & clear))
        for row, rule in enumerate((old_acquisition, phase_rules.acquisition_rule)):
            phase, taken = rule(energy, correlation)
            self.acquired_wrong[row] += int(np.sum((phase != sent) & taken))
            self.acquired_right[row] += int(np.sum((phase == sent) & taken))

    def rate(self, row):
        return self.found[row] / (len(SLIP_STEPS) * self.symbols)

    def line(self):
        return (f"false slips {self.false_slips[0]} before and {self.false_slips[1]} after, "
                f"bad symbols {self.bad[0]} and {self.bad[1]}, real slip found on its first symbol "
                f"{100 * self.rate(0):.2f}% and {100 * self.rate(1):.2f}% "
                f"(slips by a wrong step {self.wrong_step[0]} and {self.wrong_step[1]}), acquisition phase taken "
                f"wrong {self.acquired_wrong[0]} and {self.acquired_wrong[1]}, taken right "
                f"{self.acquired_right[0]} and {self.acquired_right[1]}, of {self.symbols} symbols")


def old_rule(energy, correlation, expected):
    phase, clear, _ = phase_rules.coherent_rule(energy, correlation)
    return phase, clear


def old_acquisition(energy, correlation):
    phase, _, _ = phase_rules.coherent_rule(energy, correlation)
    return phase, np.ones(phase.shape, dtype=bool)


def new_rule(energy, correlation, expected):
    return phase_rules.tracking_rule(energy, correlation, expected)


def echo_channel(count, fft_size, delay, echo_db, degrees):
    """Main path and one echo delay samples late (inside the guard), one row per symbol."""
    carriers = np.arange(count)
    amplitude = 10.0 ** (np.asarray(echo_db, dtype=float) / 20.0)
    amplitude = np.broadcast_to(amplitude, np.shape(degrees))[:, None]
    turn = np.exp(1j * (np.deg2rad(np.asarray(degrees, dtype=float))[:, None]
                        - 2.0 * np.pi * carriers[None, :] * delay / fft_size))
    return (1.0 + amplitude * turn) / np.sqrt(1.0 + amplitude ** 2)


def echo_symbols(rng, source, mode, delay, echo_dbs, count, branches, snr_db=SNR_DB, turn_degrees=0.0):
    """Branch sums of count symbols behind one echo at a random level in echo_dbs and random phases.

    Every branch has its own echo phase and noise. With turn_degrees the echo
    turns by that much from one symbol to the next, as a Doppler shift without
    its inter-carrier leakage.
    """
    sent = rng.integers(0, 4, count)
    carriers = source.symbols(rng, sent)
    level = rng.uniform(echo_dbs[0], echo_dbs[1], count)
    sigma = np.sqrt(10.0 ** (-snr_db / 10.0) / 2.0)
    energy = correlation = 0
    for _ in range(branches):
        degrees = rng.uniform(0.0, 360.0) + turn_degrees * np.arange(count) if turn_degrees \
            else rng.uniform(0.0, 360.0, count)
        channel = echo_channel(source.count, dvbt.FFT_SIZE[mode], delay, level, degrees)
        noise = rng.standard_normal(carriers.shape) + 1j * rng.standard_normal(carriers.shape)
        branch_energy, branch_correlation = phase_rules.measure(carriers * channel + sigma * noise, source.reference)
        energy = energy + branch_energy
        correlation = correlation + branch_correlation
    return energy, correlation, sent


def flat_symbols(rng, source, count, snr_db):
    sent = rng.integers(0, 4, count)
    carriers = source.receive(rng, sent, np.ones((1, source.count)), snr_db)
    return (*phase_rules.measure(carriers, source.reference), sent)


def dense_symbols(rng, name):
    """A channel of the random set through the time-domain channel, with its Doppler and ICI."""
    drawn = channel_set.draw(channel_set.case(name))
    energies, correlations, sents = [], [], []
    for _ in range(DENSE_RUNS):
        transmitter = dvbt.Transmitter(mode=drawn.case.mode, guard_divisor=drawn.case.guard_divisor,
                                       source=dvbt.RandomSource(rng),
                                       first_symbol=int(rng.integers(0, dvbt.SYMBOLS_PER_FRAME)))
        received = channel_set.receive(drawn, transmitter, DENSE_SYMBOLS, SNR_DB, rng)
        carriers = np.array([row[0] for row in received])
        energy, correlation = phase_rules.measure(carriers, transmitter.reference)
        energies.append(energy)
        correlations.append(correlation)
        sents.append(np.array([row[2].symbol_in_frame % 4 for row in received]))
    label = (f"{name} ({drawn.case.mode} 1/{drawn.case.guard_divisor}, {drawn.relative.size} paths up to "
             f"{drawn.relative.max()} samples, {drawn.doppler_hz:.0f} Hz)")
    return label, np.concatenate(energies), np.concatenate(correlations), np.concatenate(sents)


def notch_lock(rng, source, echo_db, degrees, snr_db):
    """Tracked symbols until lock per draw, refused symbols holding the good run and resetting it.

    Every draw starts tracking on a random pilot phase with the right expected
    phase, behind a fixed echo, and the lock ratio passes on every symbol.
    """
    held, reset = [], []
    false_slips = refused_count = 0
    size = dvbt.FFT_SIZE["2k"]
    sigma = np.sqrt(10.0 ** (-snr_db / 10.0) / 2.0)
    channel = echo_channel(source.count, size, size / 12, echo_db, np.full(1, degrees))
    for _ in range(NOTCH_DRAWS):
        sent = (rng.integers(0, 4) + np.arange(NOTCH_SYMBOLS)) % 4
        carriers = source.symbols(rng, sent) * channel
        noise = rng.standard_normal(carriers.shape) + 1j * rng.standard_normal(carriers.shape)
        energy, correlation = phase_rules.measure(carriers + sigma * noise, source.reference)
        phase, clear, refused = phase_rules.tracking_decision(energy, correlation, sent)
        bad = (phase != sent) & ~clear
        false_slips += int(np.sum((phase != sent) & clear))
        refused_count += int(np.sum(refused))
        held.append(phase_rules.lock_symbol(bad, refused, LOCK_SYMBOLS))
        reset.append(phase_rules.lock_symbol(bad, refused, LOCK_SYMBOLS, hold=False))
    return np.array(held), np.array(reset), false_slips, refused_count


def lock_figures(symbols):
    locked = symbols[symbols > 0]
    never = symbols.size - locked.size
    if locked.size == 0:
        return f"never within {NOTCH_SYMBOLS} in all {symbols.size}"
    return (f"median {np.median(locked):.0f}, 90% within {np.percentile(locked, 90):.0f}, "
            f"at worst {locked.max()}, never within {NOTCH_SYMBOLS} in {never}")


def expected_refusal_rule(energy, correlation, expected):
    """The refusal against the expected class instead of the weakest, which the event case must catch."""
    phase, clear, coherent = phase_rules.coherent_rule(energy, correlation)
    ratio = phase_rules.magnitude(correlation) / np.maximum(energy, np.finfo(float).tiny)
    winner = np.argmax(ratio, axis=-1)
    expected_energy = np.take_along_axis(energy, expected[..., None], axis=-1)[..., 0]
    refused = (~coherent & (np.argmax(energy, axis=-1) != expected)
               & (energy.max(axis=-1) >= phase_rules.REFUSE_FACTOR * expected_energy))
    keep = refused & (winner == expected)
    return np.where(keep, expected, phase), np.where(refused, keep, clear)


def notch_events(rng, source):
    """Branch sums with the sent class in the notch, and each event's first symbol judged by both refusals."""
    sent = rng.integers(0, 4, EVENT_SYMBOLS)
    level = rng.uniform(EVENT_ECHO_DBS[0], EVENT_ECHO_DBS[1], EVENT_SYMBOLS)
    degrees = 180.0 + 90.0 * sent + rng.uniform(-45.0, 45.0, EVENT_SYMBOLS)
    channel = echo_channel(source.count, dvbt.FFT_SIZE["2k"], dvbt.FFT_SIZE["2k"] / 12, level, degrees)
    sigma = np.sqrt(10.0 ** (-SNR_DB / 10.0) / 2.0)
    carriers = source.symbols(rng, sent) * channel
    noise = rng.standard_normal(carriers.shape) + 1j * rng.standard_normal(carriers.shape)
    energy, correlation = phase_rules.measure(carriers + sigma * noise, source.reference)
    phase, clear = phase_rules.tracking_rule(energy, correlation, sent)
    false_slips = int(np.sum((phase != sent) & clear))
    figures = {}
    for name, step in (("lost", 1), ("repeated", 3)):
        expected = (sent - step) % 4
        for rule in (phase_rules.tracking_rule, expected_refusal_rule):
            phase, clear = rule(energy, correlation, expected)
            figures[name, rule] = (float(np.mean((phase == sent) & clear)),
                                   int(np.sum((phase != sent) & (phase != expected) & clear)))
    return false_slips, figures


def counted(sums):
    count = Count()
    count.add(*sums)
    return count


def turn_per_symbol(mode):
    """Echo turn in degrees per 1/8-guard symbol at DOPPLER_HZ."""
    return 360.0 * DOPPLER_HZ * channel_set.USEFUL_TIME[mode] * 9.0 / 8.0


def main():
    started = time.process_time()
    rng = np.random.default_rng(37)
    failures = []
    sources = {mode: phase_rules.SymbolSource(mode) for mode in ("2k", "8k")}
    qpsk = phase_rules.SymbolSource("2k", "qpsk")

    def report(label, count, strict):
        print(f"{label}: {count.line()}")
        if strict and count.false_slips[1]:
            failures.append(f"{label}: {count.false_slips[1]} false slips")
        if strict and count.wrong_step[1]:
            failures.append(f"{label}: {count.wrong_step[1]} slips by a wrong step")
        if strict and count.acquired_wrong[1]:
            failures.append(f"{label}: {count.acquired_wrong[1]} wrong phases taken in acquisition")
        if not strict and count.acquired_right[1] < count.acquired_right[0]:
            failures.append(f"{label}: the right phase taken in acquisition on {count.acquired_right[1]} symbols, "
                            f"{count.acquired_right[0]} before the refusal")
        if count.found[1] < count.found[0]:
            failures.append(f"{label}: a real slip found on {count.found[1]} first symbols, "
                            f"{count.found[0]} before the refusal")
        return count

    # The echo of the fault, exactly 2048/12 late
    strong = []
    for branches in (1, 2):
        for name, source in (("QPSK", qpsk), ("64-QAM", sources["2k"])):
            count = counted(echo_symbols(rng, source, "2k", 2048 / 12, STRONG_ECHO_DBS, STRONG_ECHO_SYMBOLS, branches))
            label = (f"2k {name}, echo {STRONG_ECHO_DBS[0]} to {STRONG_ECHO_DBS[1]} dB exactly N/12 late, "
                     f"{SNR_DB:.0f} dB SNR, {branches} branch{'es' if branches > 1 else ''}")
            strong.append(report(label, count, True))
    if not all(count.false_slips[0] for count in strong):
        failures.append("the rule before the refusal takes no false slip behind the echo, so the case misses the fault")

    # Other echoes at N/12, and one turning at DOPPLER_HZ
    for mode, source in sources.items():
        size = dvbt.FFT_SIZE[mode]
        for echo_dbs in ((-0.5, 0.0), STRONG_ECHO_DBS, (-3.0, -3.0), (-6.0, -6.0)):
            for snr_db in (SNR_DB, 20.0):
                count = counted(echo_symbols(rng, source, mode, size / 12, echo_dbs, SLIP_SYMBOLS, 1, snr_db))
                report(f"{mode} echo {echo_dbs[0]} to {echo_dbs[1]} dB N/12 late, {snr_db:.0f} dB SNR", count, True)
        count = counted(echo_symbols(rng, source, mode, size / 12, STRONG_ECHO_DBS, SLIP_SYMBOLS, 1,
                                     turn_degrees=turn_per_symbol(mode)))
        report(f"{mode} echo {STRONG_ECHO_DBS[0]} to {STRONG_ECHO_DBS[1]} dB N/12 late turning at {DOPPLER_HZ:.0f} Hz, "
               f"{SNR_DB:.0f} dB SNR", count, True)

    # Echoes near N/24 of similar power, where the classes decorrelate over 12 carriers
    for mode, source in sources.items():
        size = dvbt.FFT_SIZE[mode]
        for delay in (size / 24, size / 24 - 3, size / 24 + 5):
            for echo_db in (0.0, -1.0, -3.0):
                count = counted(echo_symbols(rng, source, mode, delay, (echo_db, echo_db), SLIP_SYMBOLS, 1))
                report(f"{mode} echo {echo_db:.0f} dB {delay:.2f} samples late, {SNR_DB:.0f} dB SNR", count, False)

    # Flat channels, where a real slip must be found on every first symbol
    for mode, source in sources.items():
        for snr_db in (SNR_DB, 20.0, 30.0):
            count = report(f"{mode} flat, {snr_db:.0f} dB SNR",
                           counted(flat_symbols(rng, source, SLIP_SYMBOLS, snr_db)), True)
            if count.rate(1) < 1.0:
                failures.append(f"{mode} flat {snr_db:.0f} dB: a real slip missed on its first symbol")

    # Long and dense channels of the random set, with Doppler
    for name in DENSE_CHANNELS:
        label, *sums = dense_symbols(rng, name)
        report(f"{label}, {SNR_DB:.0f} dB SNR", counted(sums), False)

    # Lock behind a notch, with the refused symbols holding the good run and, as
    # before, resetting it
    slow_before = 0
    for echo_db in NOTCH_DBS:
        for snr_db in NOTCH_SNRS:
            for degrees in NOTCH_DEGREES:
                held, reset, false_slips, refused = notch_lock(rng, qpsk, echo_db, degrees, snr_db)
                label = (f"2k QPSK lock, echo {echo_db} dB exactly N/12 late at {degrees:.0f} degrees, "
                         f"{snr_db:.0f} dB SNR")
                print(f"{label}: tracked symbols to lock {lock_figures(held)} (refusals resetting the run: "
                      f"{lock_figures(reset)}), {refused} refused and {false_slips} false slips "
                      f"in {NOTCH_DRAWS * NOTCH_SYMBOLS} symbols")
                late = np.sum((held == 0) | (held > LOCK_WITHIN))
                if late:
                    failures.append(f"{label}: lock later than {LOCK_WITHIN} tracked symbols in {late} "
                                    f"of {NOTCH_DRAWS} draws")
                if false_slips:
                    failures.append(f"{label}: {false_slips} false slips")
                slow_before += int(np.sum((reset == 0) | (reset > LOCK_WITHIN)))
    if not slow_before:
        failures.append("refusals resetting the good run never delay lock, so the lock case misses the fault")

    # The first symbol after a symbol lost or repeated upstream, with the sent
    # class in the notch
    false_slips, figures = notch_events(rng, qpsk)
    label = (f"2k QPSK, sent class in the notch of an echo {EVENT_ECHO_DBS[0]} to {EVENT_ECHO_DBS[1]} dB "
             f"exactly N/12 late, {SNR_DB:.0f} dB SNR")
    print(f"{label}: {false_slips} false slips in {EVENT_SYMBOLS} symbols without an event")
    if false_slips:
        failures.append(f"{label}: {false_slips} false slips")
    missed_before = 0
    for name in ("lost", "repeated"):
        right, wrong = figures[name, phase_rules.tracking_rule]
        right_before, wrong_before = figures[name, expected_refusal_rule]
        print(f"{label}, symbol {name} upstream: first symbol right and clear on {100 * right:.1f}% "
              f"({100 * right_before:.1f}% with the refusal against the expected class), a third phase "
              f"taken on {wrong} ({wrong_before})")
        if wrong:
            failures.append(f"{label}, symbol {name}: a third phase taken on {wrong} first symbols")
        if right < EVENT_FIRST_RIGHT:
            failures.append(f"{label}, symbol {name}: first symbol right on {100 * right:.1f}%, "
                            f"under {100 * EVENT_FIRST_RIGHT:.0f}%")
        missed_before += wrong_before
    if not missed_before:
        failures.append("the refusal against the expected class takes no third phase, so the event case misses the fault")

    print(f"CPU time {time.process_time() - started:.0f} s")
    for failure in failures:
        print(f"FAIL: {failure}")
    if failures:
        sys.exit(1)
    print("TEST PASSED")


if __name__ == "__main__":
    main()
