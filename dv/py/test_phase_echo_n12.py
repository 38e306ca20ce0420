"""Pilot-phase classes behind one echo near an odd multiple of N/12, with the slip margin of a quarter.

Beside the class energies we try the history rule, which divides each class
energy by the same class's energies summed over the three symbols before.
"""

import sys
from pathlib import Path

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))
import dvbt  # noqa: E402
from test_phase_margin import CHUNK, class_energies  # noqa: E402

MARGIN_TOP = 4
MARGIN_SECOND = 5
SNR_DB = 25.0
ECHO_DELAY = {"2k": 171, "8k": 683}
ECHO_DBS = (-3.0, -6.0, -8.0, -10.0)
ECHO_DEGREES = np.arange(0, 360, 15)
SYMBOLS_PER_CASE = 8

# History rule
HISTORY = 3
QUARTER_DELAY = {"2k": 512, "8k": 2048}
# Symbol period with a 1/8 guard, in seconds
SYMBOL_TIME = {"2k": 2304 * 7e-6 / 64, "8k": 9216 * 7e-6 / 64}
DOPPLER_HZ = (0.0, 100.0)
FLAT_TRIALS = 50_000
FLAT_SNRS_DB = (0.0, 1.0, 10.0)


def carrier_powers(rng, mode, phases, channel):
    """|y_k|^2 of symbols with 64-QAM data, each with the boosted pilots of its phase, at SNR_DB.

    The noise is set against the unit data power, and the channel holds the
    power of both paths at one.
    """
    count = dvbt.CARRIERS[mode]
    continual, tps = dvbt.positions(mode)
    carriers = np.arange(count)
    boosted = np.isin(carriers, continual)[None, :] | (carriers[None, :] % 12 == 3 * phases[:, None])
    fixed = boosted | np.isin(carriers, tps)[None, :]
    levels = np.arange(-7, 8, 2)
    shape = (phases.size, count)
    data = (levels[rng.integers(0, levels.size, shape)] + 1j * levels[rng.integers(0, levels.size, shape)])
    data /= np.sqrt(42.0)
    sent = np.where(fixed, 1.0 + 0j, data)
    sent = np.where(boosted, dvbt.PILOT_AMPLITUDE + 0j, sent)
    sigma = np.sqrt(10.0 ** (-SNR_DB / 10.0) / 2.0)
    received = sent * channel + sigma * (rng.standard_normal(shape) + 1j * rng.standard_normal(shape))
    return np.abs(received) ** 2


def phase_metrics(mode, power):
    """Class energies over k mod 3 = 0, class p at k mod 12 = 3p, as the pilot chapter gives them."""
    carriers = np.arange(dvbt.CARRIERS[mode])
    members = np.stack([carriers % 12 == 3 * p for p in range(4)], axis=1).astype(float)
    return power @ members


def echo_channel(mode, echo_db, degrees, delay=None):
    """Main path and one echo ECHO_DELAY late whose phase against the main path is degrees at carrier 0."""
    delay = ECHO_DELAY[mode] if delay is None else delay
    carriers = np.arange(dvbt.CARRIERS[mode])
    amplitude = 10.0 ** (echo_db / 20.0)
    turn = np.exp(1j * (np.deg2rad(degrees)[:, None]
                        - 2.0 * np.pi * carriers[None, :] * delay / dvbt.FFT_SIZE[mode]))
    return (1.0 + amplitude * turn) / np.hypot(1.0, amplitude)


def judge(metric, phases):
    """Per symbol: a wrong class is largest, and a wrong class is largest by the slip margin."""
    order = np.sort(metric, axis=1)
    best = np.argmax(metric, axis=1)
    wrong = best != phases
    clear = MARGIN_TOP * order[:, -1] >= MARGIN_SECOND * order[:, -2]
    return wrong, wrong & clear


def echo_run(rng, mode, echo_db):
    """Wrong and falsely clear symbols over every echo phase and sent pilot phase."""
    cases = ECHO_DEGREES.size * 4
    degrees = np.repeat(ECHO_DEGREES, 4 * SYMBOLS_PER_CASE).astype(float)
    phases = np.tile(np.repeat(np.arange(4), SYMBOLS_PER_CASE), ECHO_DEGREES.size)
    power = carrier_powers(rng, mode, phases, echo_channel(mode, echo_db, degrees))
    wrong, slips = judge(phase_metrics(mode, power), phases)
    per_case = slips.reshape(cases, SYMBOLS_PER_CASE).mean(axis=1)
    per_degree = slips.reshape(ECHO_DEGREES.size, 4 * SYMBOLS_PER_CASE).mean(axis=1)
    return wrong, slips, per_case, per_degree


def history_judge(energy, phases):
    """Old and history rule on the symbols that have HISTORY before them: false slips, and right not clear.

    The history rule compares E[a] D[b] with E[b] D[a], D being a class's sum
    over the HISTORY symbols before, so nothing is divided.
    """
    recent = sum(energy[HISTORY - 1 - i:-1 - i] for i in range(HISTORY))
    current = energy[HISTORY:]
    sent = phases[HISTORY:]
    result = []
    for metric in (current, current / recent):
        wrong, slips = judge(metric, sent)
        order = np.sort(metric, axis=1)
        clear = MARGIN_TOP * order[:, -1] >= MARGIN_SECOND * order[:, -2]
        result.append((slips, wrong | ~clear))
    return result


def history_run(rng, mode, echo_db, doppler_hz, delay=None):
    """Runs of consecutive symbols per echo phase, the echo turning by doppler_hz against the main path."""
    count = HISTORY + 4 * SYMBOLS_PER_CASE
    turn = 360.0 * doppler_hz * SYMBOL_TIME[mode] * np.arange(count)
    old_slips = new_slips = new_unclear = symbols = 0
    for degrees in ECHO_DEGREES:
        phases = (rng.integers(0, 4) + np.arange(count)) % 4
        channel = echo_channel(mode, echo_db, degrees + turn, delay)
        energy = phase_metrics(mode, carrier_powers(rng, mode, phases, channel))
        (old, _), (new, unclear) = history_judge(energy, phases)
        old_slips += int(old.sum())
        new_slips += int(new.sum())
        new_unclear += int(unclear.sum())
        symbols += old.size
    return old_slips, new_slips, new_unclear, symbols


def flat_history(rng, snr_db, history_phases):
    """History rule on a flat 2K channel with phase 0 sent: wrong best, wrong by the margin, right clear."""
    plain = margin = clear = 0
    for _ in range(FLAT_TRIALS // CHUNK):
        recent = sum(class_energies(rng, snr_db, CHUNK, phase) for phase in history_phases)
        ratio = class_energies(rng, snr_db, CHUNK) / recent
        order = np.sort(ratio, axis=1)
        best = np.argmax(ratio, axis=1)
        wins = MARGIN_TOP * order[:, -1] >= MARGIN_SECOND * order[:, -2]
        plain += int(np.sum(best != 0))
        margin += int(np.sum((best != 0) & wins))
        clear += int(np.sum((best == 0) & wins))
    return plain, margin, clear


def main():
    rng = np.random.default_rng(1)
    failed = False

    # Without the echo the sent class must be clear on every symbol, or the model is wrong
    for mode in ("2k", "8k"):
        phases = np.repeat(np.arange(4), SYMBOLS_PER_CASE)
        power = carrier_powers(rng, mode, phases, np.ones((1, dvbt.CARRIERS[mode])))
        order = np.sort(phase_metrics(mode, power), axis=1)
        best = np.argmax(phase_metrics(mode, power), axis=1)
        if np.any(best != phases) or np.any(MARGIN_TOP * order[:, -1] < MARGIN_SECOND * order[:, -2]):
            print(f"FAIL: {mode} without an echo, the sent class is not clear on every symbol")
            failed = True

    worst = None
    for mode in ("2k", "8k"):
        for echo_db in ECHO_DBS:
            wrong, slips, per_case, per_degree = echo_run(rng, mode, echo_db)
            symbols = wrong.size
            top = int(np.argmax(per_degree))
            print(f"{mode} echo {echo_db:.0f} dB {ECHO_DELAY[mode]} samples late: wrong class best on "
                  f"{wrong.sum()} of {symbols} symbols, by the margin on {slips.sum()} "
                  f"({100.0 * slips.mean():.1f}%), {np.sum(per_case > 0)} of {per_case.size} cases "
                  f"(echo phase, sent phase) with a false slip, {np.sum(per_case >= 0.5)} on half their "
                  f"symbols or more, most at {ECHO_DEGREES[top]} degrees "
                  f"({100.0 * per_degree[top]:.0f}% of its symbols)")
            print("  false slips per echo phase: "
                  + " ".join(f"{d}:{100.0 * f:.0f}%" for d, f in zip(ECHO_DEGREES, per_degree)))
            if slips.any():
                failed = True
                if mode == "2k" and (worst is None or per_degree[top] > worst[2]):
                    worst = (echo_db, ECHO_DEGREES[top], per_degree[top])
    # History rule beside the class energies, on the same symbols
    history_failed = False
    cases = [(mode, ECHO_DELAY[mode], echo_db, doppler) for doppler in DOPPLER_HZ for mode in ("2k", "8k")
             for echo_db in ECHO_DBS]
    cases += [(mode, QUARTER_DELAY[mode], -3.0, 0.0) for mode in ("2k", "8k")]
    for mode, delay, echo_db, doppler in cases:
        old, new, unclear, symbols = history_run(rng, mode, echo_db, doppler, delay)
        print(f"{mode} echo {echo_db:.0f} dB {delay} samples late, {doppler:.0f} Hz against the main path: "
              f"false slips {old} of {symbols} with the class energies, {new} with the history rule, "
              f"which leaves the sent class unclear on {unclear}")
        if new:
            history_failed = True

    # History rule in flat noise, after consecutive symbols and after one lost symbol
    for snr_db in FLAT_SNRS_DB:
        for history_phases, what in (((3, 2, 1), "consecutive"), ((2, 1, 0), "one symbol lost")):
            plain, margin, clear = flat_history(rng, snr_db, history_phases)
            print(f"2K flat {snr_db:.0f} dB SNR, {what}: with the history rule a wrong class is best in "
                  f"{plain} of {FLAT_TRIALS}, by the margin in {margin}, and the sent class is clear in {clear}")
            if margin or (snr_db == 10.0 and clear != FLAT_TRIALS):
                history_failed = True
    if history_failed:
        print("FAIL: the history rule takes false slips, or misses a real one at 10 dB")
        failed = True

    if worst is not None:
        print(f"worst 2K case: echo {worst[0]:.0f} dB at {worst[1]} degrees, false slips on "
              f"{100.0 * worst[2]:.0f}% of its symbols")
        print("FAIL: a wrong class won by the slip margin behind the echo")
    if failed:
        sys.exit(1)
    print("TEST PASSED")


if __name__ == "__main__":
    main()
