"""Pilot-phase classes in a deep flat fade, with and without the slip margin of a quarter.

Beside the class energies we run the loops' phase decision, which takes the
coherent pilot correlation first and the energies when it is not clear, both
as in acquisition and as in tracking, where the sent class is the expected one.
"""

import sys
from pathlib import Path

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))
import dvbt  # noqa: E402
import phase_rules  # noqa: E402

TRIALS = 200_000
CHUNK = 10_000
MARGIN_TOP = 4
MARGIN_SECOND = 5


def class_metrics(rng, snr_db, trials, phase=0):
    """Energies and coherent correlations of the four classes k mod 12 = 0, 3, 6, 9 of a 2K symbol.

    The data are 64-QAM, the noise is set against the unit data power, and the
    boosted pilots of the symbol's phase sit at k mod 12 = 3 * phase. Every
    pilot and TPS carrier is sent with a positive sign, so the received values
    are already the a_k of the coherent correlation.
    """
    count = dvbt.CARRIERS["2k"]
    continual, tps = dvbt.positions("2k")
    carriers = np.arange(0, count, 3)
    boosted = np.isin(carriers, continual) | (carriers % 12 == 3 * phase)
    fixed = boosted | np.isin(carriers, tps)
    levels = np.arange(-7, 8, 2)
    data = (rng.choice(levels, (trials, carriers.size)) + 1j * rng.choice(levels, (trials, carriers.size)))
    data /= np.sqrt(42.0)
    sent = np.where(fixed, 1.0 + 0j, data)
    sent = np.where(boosted, dvbt.PILOT_AMPLITUDE + 0j, sent)
    sigma = np.sqrt(10.0 ** (-snr_db / 10.0) / 2.0)
    received = sent + sigma * (rng.standard_normal(sent.shape) + 1j * rng.standard_normal(sent.shape))
    power = np.abs(received) ** 2
    classes = (carriers % 12) // 3
    step = phase_rules.PAIR_DISTANCE // 3
    products = received[:, step:] * np.conj(received[:, :-step])
    energy = np.stack([power[:, classes == c].sum(axis=1) for c in range(4)], axis=1)
    correlation = np.stack([products[:, classes[step:] == c].sum(axis=1) for c in range(4)], axis=1)
    return energy, correlation


def wrong_wins(rng, snr_db):
    """Symbols whose best class is wrong, wrong by the margin, and wrong and clear by the loops' decision.

    The last count adds those of acquisition and of tracking.
    """
    plain = margin = decided = 0
    for _ in range(TRIALS // CHUNK):
        energy, correlation = class_metrics(rng, snr_db, CHUNK)
        right = energy[:, 0]
        wrong = energy[:, 1:].max(axis=1)
        plain += int(np.sum(wrong > right))
        margin += int(np.sum(MARGIN_TOP * wrong >= MARGIN_SECOND * right))
        phase, clear, _ = phase_rules.coherent_rule(energy, correlation)
        decided += int(np.sum((phase != 0) & clear))
        phase, clear = phase_rules.tracking_rule(energy, correlation, np.zeros(CHUNK, dtype=int))
        decided += int(np.sum((phase != 0) & clear))
    return plain, margin, decided


def main():
    rng = np.random.default_rng(1)
    failed = False
    for snr_db in (0.0, 1.0):
        plain, margin, decided = wrong_wins(rng, snr_db)
        print(f"{snr_db:.0f} dB SNR: wrong class best in {plain} of {TRIALS}, by the margin in {margin}, "
              f"wrong and clear by the loops' decision in {decided}")
        if margin != 0 or decided != 0:
            print("FAIL: a wrong class won by the margin")
            failed = True
    plain, _, _ = wrong_wins(rng, 0.0)
    if plain < 50:
        print(f"FAIL: only {plain} wrong classes at 0 dB, the model misses the fault")
        failed = True

    # A real slip at 10 dB SNR must still clear the margin
    energy, correlation = class_metrics(rng, 10.0, CHUNK)
    second = np.sort(energy, axis=1)[:, -2]
    clear = int(np.sum((np.argmax(energy, axis=1) == 0) & (MARGIN_TOP * energy[:, 0] >= MARGIN_SECOND * second)))
    phase, decided, _ = phase_rules.coherent_rule(energy, correlation)
    found = int(np.sum((phase == 0) & decided))
    slipped = np.full(CHUNK, 1 + np.arange(CHUNK) % 3)
    phase, decided = phase_rules.tracking_rule(energy, correlation, slipped)
    found_tracking = int(np.sum((phase == 0) & decided))
    print(f"10 dB SNR: right class clear by the margin in {clear} of {CHUNK}, by the loops' decision in {found}, "
          f"and in tracking one to three symbols after a slip in {found_tracking}")
    if clear != CHUNK or found != CHUNK or found_tracking != CHUNK:
        print("FAIL: a real slip at 10 dB would be missed")
        failed = True
    if failed:
        sys.exit(1)
    print("TEST PASSED")


if __name__ == "__main__":
    main()
