"""Bit-exact model of vb_dd, from the Arithmetic and Write order sections of its chapter."""

CARRIERS = {0: 1705, 1: 6817}
FFT_SIZE = {0: 2048, 1: 8192}
LANES = 4
SIGN_WORDS = 214

KIND_DATA = 0
KIND_SCATTERED = 1
KIND_CONTINUAL = 2
KIND_TPS = 3

MAX18 = (1 << 17) - 1
MIN18 = -(1 << 17)

# Base level and slicer edges per constellation code on the output scale
BASE_LEVEL = {0: 362, 1: 162, 2: 79, 3: 79}
EDGES = {0: [], 1: [324], 2: [158, 316, 474], 3: [158, 316, 474]}

# Reciprocal table as typed in the specification, (s, m) by constellation and {|a_re|, |a_im|}
RECIP = {
    0: {(1, 1): (17, 92692)},
    1: {
        (1, 1): (16, 103563),
        (1, 3): (18, 82850),
        (3, 3): (19, 92056),
    },
    2: {
        (1, 1): (15, 106185),
        (1, 3): (17, 84948),
        (1, 5): (19, 130689),
        (1, 7): (19, 67958),
        (3, 3): (18, 94387),
        (3, 5): (19, 99939),
        (3, 7): (20, 117170),
        (5, 5): (19, 67958),
        (5, 7): (20, 91836),
        (7, 7): (20, 69345),
    },
}
RECIP[3] = RECIP[2]


def groups(mode):
    return FFT_SIZE[mode] // LANES


def first_group(mode):
    return carrier_bin(mode, 0) // LANES


def carrier_bin(mode, carrier):
    return (carrier - (CARRIERS[mode] - 1) // 2) % FFT_SIZE[mode]


def sat18(value):
    return max(-MAX18, min(MAX18, value))


def round_shift(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def recip_from_formula(level, energy):
    """(s, m) with m / 2^s = 512 / (L e) rounded half up and 2^16 <= m < 2^17."""
    numerator = 512
    denominator = level * energy
    shift = 0
    while (numerator << shift) < (denominator << 16):
        shift += 1
    while (numerator << shift) >= (denominator << 17):
        shift -= 1
    mantissa = ((numerator << (shift + 1)) + denominator) // (2 * denominator)
    if mantissa >= 1 << 17:
        shift -= 1
        mantissa = ((numerator << (shift + 1)) + denominator) // (2 * denominator)
    return shift, mantissa


def check_recip_table():
    """Every typed entry against the formula, and every pair of the constellation present."""
    errors = []
    for code, table in RECIP.items():
        levels = [1] + [edge // BASE_LEVEL[code] + 1 for edge in EDGES[code]]
        expected_pairs = {(a, b) for a in levels for b in levels if a <= b}
        if set(table) != expected_pairs:
            errors.append(f"constellation {code}: pairs {sorted(table)} not {sorted(expected_pairs)}")
        for (a, b), entry in table.items():
            formula = recip_from_formula(BASE_LEVEL[code], a * a + b * b)
            if entry != formula:
                errors.append(f"constellation {code} {{{a}, {b}}}: table {entry}, formula {formula}")
    return errors


def level_index(value, code):
    magnitude = abs(value)
    index = 1
    for position, edge in enumerate(EDGES[code]):
        if magnitude >= edge:
            index = 2 * position + 3
    return -index if value < 0 else index


def data_ls(y, decision, code, stats=None):
    a_re = level_index(decision[0], code)
    a_im = level_index(decision[1], code)
    pair = tuple(sorted((abs(a_re), abs(a_im))))
    shift, mantissa = RECIP[code][pair]
    p_re = a_re * y[0] + a_im * y[1]
    p_im = a_re * y[1] - a_im * y[0]
    assert -(1 << 21) <= p_re < (1 << 21) and -(1 << 21) <= p_im < (1 << 21)
    assert abs(p_re * mantissa) < (1 << 38) and abs(p_im * mantissa) < (1 << 38)
    exact = (round_shift(p_re * mantissa, shift), round_shift(p_im * mantissa, shift))
    if stats is not None:
        stats[("pair", code, pair)] += 1
        stats["saturated"] += sum(1 for part in exact if sat18(part) != part)
    return sat18(exact[0]), sat18(exact[1])


def reference_sign(signs, carrier):
    return 1 - 2 * ((signs[carrier // 32] >> (carrier % 32)) & 1)


def pilot_ls(y, sign):
    return tuple(sat18(round_shift(3 * sign * part, 2)) for part in y)


def carrier_value(carrier, kind, decision, rel, y, h, code, rel_min, signs, stats=None):
    if kind in (KIND_SCATTERED, KIND_CONTINUAL):
        sign = reference_sign(signs, carrier)
        if stats is not None:
            stats[("pilot", sign)] += 1
        return pilot_ls(y, sign)
    if stats is not None and kind == KIND_DATA:
        stats["rel at REL_MIN"] += rel == rel_min
        stats["rel at REL_MIN - 1"] += rel == rel_min - 1
        stats["rel below REL_MIN"] += rel < rel_min
    if kind == KIND_DATA and rel >= rel_min:
        return data_ls(y, decision, code, stats)
    if stats is not None:
        stats[("kept H1", kind)] += 1
        stats["kept H1 at -2^17"] += MIN18 in h
    return tuple(h)


def run_job(job, signs, stats=None):
    """Writes of one job, per branch a list of (set, group, [8 values]) in issue order.

    job: dict with mode, code, rel_min, sets (per branch) and carriers, a list of
    (kind, dec_i, dec_q, rel, ys, hs) with ys and hs one (re, im) pair per branch.
    """
    mode = job["mode"]
    count = CARRIERS[mode]
    group_count = groups(mode)
    branches = len(job["sets"])
    assert len(job["carriers"]) == count

    memory = [dict() for _ in range(branches)]
    for carrier, (kind, dec_i, dec_q, rel, ys, hs) in enumerate(job["carriers"]):
        for branch in range(branches):
            value = carrier_value(carrier, kind, (dec_i, dec_q), rel, ys[branch], hs[branch],
                                  job["code"], job["rel_min"], signs, stats)
            slot = carrier_bin(mode, carrier)
            assert slot not in memory[branch], "two carriers in one bin"
            memory[branch][slot] = value

    writes = []
    for branch in range(branches):
        sequence = []
        for step in range(group_count):
            group = (first_group(mode) + step) % group_count
            values = []
            for lane in range(LANES):
                values.extend(memory[branch].pop(LANES * group + lane, (0, 0)))
            sequence.append((job["sets"][branch], group, values))
        assert not memory[branch], "carrier left unwritten"
        writes.append(sequence)
    check_writes(job, writes)
    return writes


def check_writes(job, writes):
    """Invariants of a job's writes: one write per group, guard bins zero, issue order."""
    mode = job["mode"]
    group_count = groups(mode)
    active = {carrier_bin(mode, k) for k in range(CARRIERS[mode])}
    for sequence in writes:
        assert len(sequence) == group_count, "write count"
        assert sorted(group for _, group, _ in sequence) == list(range(group_count)), \
            "a group written twice or never"
        for step, (_, group, values) in enumerate(sequence):
            assert group == (first_group(mode) + step) % group_count, f"order at write {step}"
            for lane in range(LANES):
                if LANES * group + lane not in active:
                    assert values[2 * lane] == 0 and values[2 * lane + 1] == 0, \
                        f"guard bin {LANES * group + lane} not zero"


def self_check():
    """Figures of the specification that the model must reproduce."""
    errors = check_recip_table()
    if data_ls((12000, -4000), (486, -162), 1) != (12642, 0):
        errors.append("worked example of the data LS value")
    for mode, (g0, last, guard_groups) in {1: (1196, 852, 343), 0: (299, 213, 85)}.items():
        if first_group(mode) != g0:
            errors.append(f"mode {mode}: G0 {first_group(mode)} not {g0}")
        if carrier_bin(mode, CARRIERS[mode] - 1) != LANES * last:
            errors.append(f"mode {mode}: last carrier not lane 0 of group {last}")
        carrier_groups = (CARRIERS[mode] - 1) // LANES + 1
        if groups(mode) - carrier_groups != guard_groups:
            errors.append(f"mode {mode}: {groups(mode) - carrier_groups} guard groups")
    return errors
