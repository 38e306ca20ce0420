"""Scattered-pilot phase decisions in floating point: the class energies and the coherent rule."""

import numpy as np

import dvbt

ENERGY_TOP = 4
ENERGY_SECOND = 5
COHERENT_RATIO = 2
# The winner's ratio Q/E must reach 2/5
COHERENT_FLOOR = 2.5
# Distance in carriers between the two pilots of one scattered-pilot class that the coherent rule pairs
PAIR_DISTANCE = 12
# An energy winner is refused at this many times the energy of the weakest class
REFUSE_FACTOR = 4


def magnitude(values):
    """The loops' approximation of the modulus, max + min / 2 of the parts (1 to 1.118 times |C|)."""
    re = np.abs(values.real)
    im = np.abs(values.imag)
    return np.maximum(re, im) + 0.5 * np.minimum(re, im)


def measure(carriers, reference):
    """Class energies E[p] and class correlations C[p] of symbols given on every carrier (rows)."""
    count = carriers.shape[-1]
    grid = np.arange(0, count, 3)
    classes = (grid % 12) // 3
    power = np.abs(carriers[..., grid]) ** 2
    signed = carriers[..., grid] * reference[grid]
    later = grid >= PAIR_DISTANCE
    products = np.zeros_like(signed)
    step = PAIR_DISTANCE // 3
    products[..., step:] = signed[..., step:] * np.conj(signed[..., :-step])
    energy = np.stack([power[..., classes == p].sum(axis=-1) for p in range(4)], axis=-1)
    correlation = np.stack([products[..., later & (classes == p)].sum(axis=-1) for p in range(4)], axis=-1)
    return energy, correlation


def energy_rule(energy):
    """Phase and clear flag of the class energies: the largest, clear at 5/4 of the runner-up."""
    order = np.sort(energy, axis=-1)
    phase = np.argmax(energy, axis=-1)
    clear = ENERGY_TOP * order[..., -1] >= ENERGY_SECOND * order[..., -2]
    return phase, clear


def coherent_rule(energy, correlation):
    """Phase and clear flag of the coherent rule, which falls back to the class energies when not clear.

    The winner has the largest ratio Q/E and is clear at twice the runner-up's
    ratio and a ratio of at least 1/COHERENT_FLOOR.
    """
    strength = magnitude(correlation)
    ratio = strength / np.maximum(energy, np.finfo(float).tiny)
    order = np.sort(ratio, axis=-1)
    winner = np.argmax(ratio, axis=-1)
    coherent = ((order[..., -1] >= COHERENT_RATIO * order[..., -2])
                & (COHERENT_FLOOR * order[..., -1] >= 1.0))
    fallback, fallback_clear = energy_rule(energy)
    phase = np.where(coherent, winner, fallback)
    clear = coherent | fallback_clear
    return phase, clear, coherent


def refused_energy(energy, coherent):
    """Symbols whose energy winner is refused: no clear coherent winner, and REFUSE_FACTOR times the weakest class."""
    return ~coherent & (energy.max(axis=-1) >= REFUSE_FACTOR * energy.min(axis=-1))


def tracking_rule(energy, correlation, expected):
    """Phase and clear flag of the loops in tracking, against the expected class of each symbol."""
    phase, clear, _ = tracking_decision(energy, correlation, expected)
    return phase, clear


def tracking_decision(energy, correlation, expected):
    """Phase, clear flag and refusal of the loops in tracking.

    An energy winner with at least REFUSE_FACTOR times the energy of the
    weakest class is refused, as in acquisition, because the pilot boost alone
    cannot give such a gap. A refused symbol keeps the expected class when that
    class has the largest ratio Q/E, and is left not clear otherwise. The third
    value marks the refused symbols that were not kept.
    """
    phase, clear, coherent = coherent_rule(energy, correlation)
    strength = magnitude(correlation)
    ratio = strength / np.maximum(energy, np.finfo(float).tiny)
    winner = np.argmax(ratio, axis=-1)
    refused = refused_energy(energy, coherent)
    keep = refused & (winner == expected)
    phase = np.where(keep, expected, phase)
    clear = np.where(refused, keep, clear)
    return phase, clear, refused & ~keep


def lock_symbol(bad, refused, lock_symbols, hold=True):
    """Tracked symbols until lock (0 if never) for per-symbol bad and refused flags.

    A good symbol counts up the good run and a bad one resets it. With hold,
    a refused symbol leaves the good run where it is, as the loops do.
    """
    run = 0
    for index, (symbol_bad, symbol_refused) in enumerate(zip(bad, refused)):
        if symbol_bad and symbol_refused and hold:
            continue
        run = 0 if symbol_bad else run + 1
        if run >= lock_symbols:
            return index + 1
    return 0


def acquisition_rule(energy, correlation):
    """Phase of the loops in acquisition and whether it is taken.

    An energy winner at REFUSE_FACTOR times the weakest class is refused, and
    acquisition then waits for the next symbol. Any other phase is taken,
    clear or not.
    """
    phase, _, coherent = coherent_rule(energy, correlation)
    return phase, ~refused_energy(energy, coherent)


def judge(phase, clear, sent):
    """False slips (a wrong phase that is clear), and symbols on which a real slip would be missed."""
    right = phase == sent
    return ~right & clear, ~(right & clear)


class SymbolSource:
    """Sent carriers of random DVB-T symbols, 64-QAM data unless told, one row per symbol, by pilot phase."""

    def __init__(self, mode, constellation="64qam"):
        self.transmitter = dvbt.Transmitter(mode=mode, guard_divisor=8)
        self.count = self.transmitter.carrier_count
        self.reference = self.transmitter.reference
        self.kinds = np.stack([self.transmitter.carrier_kinds(p) for p in range(4)])
        self.size, self.norm = dvbt.CONSTELLATIONS[constellation]

    def symbols(self, rng, phases):
        kind = self.kinds[phases]
        shape = kind.shape
        levels = np.arange(1 - self.size, self.size, 2)
        data = levels[rng.integers(0, self.size, shape)] + 1j * levels[rng.integers(0, self.size, shape)]
        sent = data / self.norm
        pilots = (kind == dvbt.KIND_SCATTERED) | (kind == dvbt.KIND_CONTINUAL)
        sent = np.where(pilots, dvbt.PILOT_AMPLITUDE * self.reference, sent)
        tps_sign = rng.choice((-1.0, 1.0), shape[0])[:, None]
        sent = np.where(kind == dvbt.KIND_TPS, tps_sign * self.reference, sent)
        return sent

    def receive(self, rng, phases, channel, snr_db):
        sent = self.symbols(rng, phases)
        sigma = np.sqrt(10.0 ** (-snr_db / 10.0) / 2.0)
        noise = rng.standard_normal(sent.shape) + 1j * rng.standard_normal(sent.shape)
        return sent * channel + sigma * noise


def both_rules(carriers, reference, sent):
    """False slips and missed real slips per symbol, class energies then coherent rule."""
    energy, correlation = measure(carriers, reference)
    old = judge(*energy_rule(energy), sent)
    phase, clear, _ = coherent_rule(energy, correlation)
    new = judge(phase, clear, sent)
    return old, new
