"""Bit-exact model of vb_tapest, written from the tap estimator chapter of the specification."""

from dataclasses import dataclass, field

import numpy as np

FFT_SIZE = {0: 2048, 1: 8192}
CARRIERS = {0: 1705, 1: 6817}
GAIN_SHIFT = {0: 3, 1: 5}
GRID_SPAN = {0: 683, 1: 2731}

OP_SEARCH_GRID, OP_SEARCH_FULL, OP_NONE = 0, 1, 2

MAX_TAPS = 32
MAX_ITERATIONS = 48
KERNEL_HALF = 16
MANTISSA_MAX = (1 << 17) - 1

STOP_NO_CANDIDATE, STOP_TAP_CAP, STOP_LSE, STOP_ITER_CAP = 0, 1, 2, 3

# Carrier-scale units of TAP_THRESH.START and LSE_THRESH
THRESH_SHIFT = 8
LSE_SHIFT = 32
MEASURE_LIMIT = (1 << 18) - 1
LSE_BITS = 49

# Carrier-scale unit of the fallback levels, 2^F
FALLBACK_SHIFT = {0: 32, 1: 36}


def sat18(value):
    return np.clip(value, -MANTISSA_MAX, MANTISSA_MAX)


def round_shift(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def magnitude(re, im):
    """max + min/2 of the exact absolute values, elementwise."""
    a, b = np.abs(re), np.abs(im)
    return np.maximum(a, b) + (np.minimum(a, b) >> 1)


def ceil_shift(value, shift):
    """value * 2^shift rounded up, for a non-negative value and either sign of shift."""
    if shift >= 0:
        return value << shift
    return -((-value) >> -shift)


def measure_threshold(level, exponent):
    """Smallest measure m with m * 2^exponent >= level * 2^8, limited to 2^18 - 1."""
    return min(ceil_shift(level, THRESH_SHIFT - exponent), MEASURE_LIMIT)


def lse_limit(level, exponent):
    """The search stops while LSE * 2^(2 exponent) < level * 2^32."""
    return min(ceil_shift(level, LSE_SHIFT - 2 * exponent), 1 << LSE_BITS)


def fallback_limit(level, exponent, mode):
    """Smallest LSE that falls back, LSE * 2^(2 exponent) >= level * 2^F, 0 for a level of 0."""
    if level == 0:
        return 0
    return min(ceil_shift(level, FALLBACK_SHIFT[mode] - 2 * exponent), 1 << LSE_BITS)


def out_of_reach(delay, centre, size):
    """A circular distance of N/64 or more from the one-dimensional centre."""
    offset = (delay - centre) % size
    return 64 * min(offset, size - offset) >= size


def signed_exp(value):
    value &= 0x3F
    return value - 64 if value >= 32 else value


def reciprocal(kernel):
    centre = int(kernel[KERNEL_HALF])
    return (1 << 33) // centre if centre >= 1 << 15 else 0


def ls_value(re, im, recip):
    return (int(sat18(round_shift(re * recip, 18))), int(sat18(round_shift(im * recip, 18))))


def contribution(value, weight):
    """s_j(v) for one kernel word, per component, with v at half scale."""
    return (round_shift(value[0] * weight, 15), round_shift(value[1] * weight, 15))


def tail_bound(delay, committed, size):
    """Sum of the tail bounds of the taps committed earlier in this search at a picked delay."""
    bound = 0
    for tap_delay, value in committed:
        distance = min((delay - tap_delay) % size, (tap_delay - delay) % size)
        if distance > KERNEL_HALF:
            bound += int(magnitude(np.int64(value[0]), np.int64(value[1]))) >> (distance.bit_length() - 1)
    return bound


def signed_tau(tau):
    tau &= (1 << 14) - 1
    return tau - (1 << 14) if tau >= 1 << 13 else tau


@dataclass
class Iteration:
    index: int
    delay: int
    commit: int
    value: tuple
    lse: int
    measure: int = 0
    bound: int = 0
    change: int = 0


@dataclass
class SearchReport:
    taps: int = 0
    iterations: int = 0
    stop: int = 0
    lse: int = 0
    fallback: int = 0
    log: list = field(default_factory=list)
    history: list = field(default_factory=list)


class TapEstimator:
    """The unit's state: two transform-memory sets and the held tap list."""

    def __init__(self):
        self.sets = [np.zeros((8192, 2), dtype=np.int64), np.zeros((8192, 2), dtype=np.int64)]
        self.known = [False, False]
        self.reset()

    def reset(self):
        self.taps = []
        self.from_grid = False
        self.exponent = 0
        # The list is the grid estimate: its grid search committed taps and did not fall back
        self.estimate = False
        # Set by a grid search that left no estimate
        self.rejected = False

    def load(self, which, samples):
        size = samples.shape[0]
        self.sets[which][:size] = samples
        self.known[which] = True

    # Search

    def search(self, op, mode, tau_c, tap_cap, iter_cap, search_win, start, fall, lse_thresh,
               kernel, rd_set, exponent=THRESH_SHIFT, fallback_level=0, est_mode=0, tau_c_1d=0):
        size = FFT_SIZE[mode]
        memory = self.sets[rd_set]
        assert self.known[rd_set], "search on a set with unknown contents"
        tap_cap = min(tap_cap, MAX_TAPS)
        iter_cap = min(iter_cap, MAX_ITERATIONS)
        length = GRID_SPAN[mode] if op == OP_SEARCH_GRID else min(search_win, size)
        first = (signed_tau(tau_c) - (length >> 1)) % size
        report = SearchReport()
        seeded = op == OP_SEARCH_FULL and self.estimate
        self.estimate = False

        narrow = op == OP_SEARCH_FULL and self.rejected and length < GRID_SPAN[mode]
        self.rejected = op == OP_SEARCH_GRID
        if tap_cap == 0 or iter_cap == 0 or length == 0 or narrow:
            report.stop = STOP_TAP_CAP if tap_cap == 0 else STOP_ITER_CAP if iter_cap == 0 else STOP_NO_CANDIDATE
            return report

        # A full-density search on the grid estimate keeps the taps outside its span
        kept = [d for d, _ in self.taps if (d - first) % size >= length] if seeded else []
        if len(kept) >= tap_cap:
            report.stop = STOP_TAP_CAP
            return report

        span = (first + np.arange(length)) % size
        around = (first - 1 + np.arange(length + 2)) % size
        in_span = np.zeros(size, dtype=bool)
        in_span[span] = True
        recip = reciprocal(kernel)
        offsets = np.arange(-KERNEL_HALF, KERNEL_HALF + 1)
        threshold = start & 0xFFFF
        exponent = signed_exp(exponent)
        limit = lse_limit(lse_thresh & 0xFFFFFFFF, exponent)
        lse = int(np.sum(memory[span, 0] ** 2 + memory[span, 1] ** 2))
        committed = 0

        while True:
            measure = magnitude(memory[around, 0], memory[around, 1])
            difference = np.diff(measure)
            peak = (difference[:-1] > 0) & (difference[1:] <= 0)
            level = measure[1:-1] >= measure_threshold(threshold, exponent)
            fresh = ~np.isin(span, report.history)
            candidates = peak & level & fresh
            if not np.any(candidates):
                report.stop = STOP_NO_CANDIDATE
                break
            position = int(np.argmax(np.where(candidates, measure[1:-1], -1)))
            delay = int(span[position])
            value = ls_value(int(memory[delay, 0]), int(memory[delay, 1]), recip)

            where = (delay + offsets) % size
            new = np.empty((offsets.size, 2), dtype=np.int64)
            for j, weight in enumerate(kernel):
                s_re, s_im = contribution(value, int(weight))
                new[j, 0] = sat18(memory[where[j], 0] - s_re)
                new[j, 1] = sat18(memory[where[j], 1] - s_im)
            old = memory[where]
            counted = in_span[where]
            change = int(np.sum((new[counted] ** 2).sum(axis=1) - (old[counted] ** 2).sum(axis=1)))

            # The list holds only this search's taps once it has committed one
            bound = tail_bound(delay, self.taps if committed else [], size)
            commit = change < 0 and int(measure[position + 1]) > bound
            if commit:
                memory[where] = new
                if committed == 0:
                    self.taps = [(d, (0, 0)) for d in kept]
                    self.from_grid = op == OP_SEARCH_GRID
                    self.exponent = exponent
                self.taps.append((delay, value))
                committed += 1
                assert change < 0
                lse += change
            report.history.append(delay)
            report.log.append(Iteration(report.iterations, delay, int(commit), value, lse,
                                        int(measure[position + 1]), bound, change))
            report.iterations += 1
            threshold = (threshold * (fall & 0xFFFF)) >> 16

            if len(kept) + committed == tap_cap:
                report.stop = STOP_TAP_CAP
                break
            if lse < limit:
                report.stop = STOP_LSE
                break
            if report.iterations == iter_cap:
                report.stop = STOP_ITER_CAP
                break

        report.taps = committed
        report.lse = lse

        # Fallback, unless a one-dimensional list holds a tap that the own-pilot
        # interpolation around the unclamped centre cannot reach
        listed = [d for d, _ in self.taps] if committed else []
        beyond = est_mode == 1 and any(out_of_reach(d, signed_tau(tau_c_1d), size) for d in listed)
        report.fallback = int(committed > 0 and report.stop != STOP_LSE and fallback_level != 0 and
                              lse >= fallback_limit(fallback_level, exponent, mode) and not beyond)
        self.estimate = op == OP_SEARCH_GRID and committed > 0 and not report.fallback
        self.rejected = op == OP_SEARCH_GRID and (committed == 0 or bool(report.fallback))
        self.check_search(report, tap_cap, iter_cap)
        return report

    @staticmethod
    def check_search(report, tap_cap, iter_cap):
        lses = [entry.lse for entry in report.log]
        assert all(b <= a for a, b in zip(lses, lses[1:])), "LSE rose"
        assert report.iterations <= iter_cap <= MAX_ITERATIONS
        assert report.taps <= tap_cap <= MAX_TAPS
        assert len(set(report.history)) == len(report.history), "delay picked twice"

    # Re-estimation and gain correction

    def values(self, mode, tau_c, kernel, gain, rd_set):
        if not self.taps:
            return
        size = FFT_SIZE[mode]
        memory = self.sets[rd_set]
        recip = reciprocal(kernel)
        offsets = np.arange(-KERNEL_HALF, KERNEL_HALF + 1)
        strength = [int(magnitude(np.int64(v[0]), np.int64(v[1]))) for _, v in self.taps]
        order = sorted(range(len(self.taps)), key=lambda i: (-strength[i], i))

        for index in order:
            delay, value = self.taps[index]
            centre = contribution(value, int(kernel[KERNEL_HALF]))
            a_re = int(memory[delay, 0]) + centre[0]
            a_im = int(memory[delay, 1]) + centre[1]
            new_value = ls_value(a_re, a_im, recip)
            where = (delay + offsets) % size
            for j, weight in enumerate(kernel):
                old_s = contribution(value, int(weight))
                new_s = contribution(new_value, int(weight))
                memory[where[j], 0] = sat18(memory[where[j], 0] + old_s[0] - new_s[0])
                memory[where[j], 1] = sat18(memory[where[j], 1] + old_s[1] - new_s[1])
            self.taps[index] = (delay, new_value)

        if self.from_grid:
            bits = size.bit_length() - 1
            tau = signed_tau(tau_c)
            for index, (delay, value) in enumerate(self.taps):
                delta = (delay - tau) % size
                if delta >= size >> 1:
                    delta -= size
                k = min(abs(delta) >> GAIN_SHIFT[mode], 63)
                assert bits in (11, 13)
                g = int(gain[k])
                if k < 63:
                    step = abs(delta) & ((1 << GAIN_SHIFT[mode]) - 1)
                    g += round_shift((int(gain[k + 1]) - g) * step, GAIN_SHIFT[mode])
                self.taps[index] = (delay, (int(sat18(round_shift(value[0] * g, 14))),
                                            int(sat18(round_shift(value[1] * g, 14)))))

    # Tap vector

    def write(self, mode, wr_set, shift=0):
        """The list in the window of the written symbol, shift samples after the searched one's."""
        size = FFT_SIZE[mode]
        memory = self.sets[wr_set]
        memory[:size] = 0
        for delay, value in self.taps:
            memory[(delay + shift) % size] = value
        self.known[wr_set] = True


def kernel_table(mode):
    """Kernel words a firmware would load: a unit tap through the guard-band null, over N, in 2^16 units."""
    size = FFT_SIZE[mode]
    count = CARRIERS[mode]
    words = []
    for j in range(-KERNEL_HALF, KERNEL_HALF + 1):
        value = count / size if j == 0 else np.sin(np.pi * count * j / size) / (size * np.sin(np.pi * j / size))
        words.append(int(np.floor(value * 65536 + 0.5)))
    return words


# Case files of the unit testbench

CASE_FIELDS = ("reset_before", "mode", "search_op", "tau_c", "tap_cap", "iter_cap", "search_win",
               "thresh_start", "thresh_fall", "lse_thresh", "dd_thresh_start", "dd_thresh_fall",
               "dd_lse_thresh", "exp", "run_values", "run_write", "snap_req", "load_cir",
               "alias_from", "fallback_level", "dd_fallback_level", "est_mode", "tau_c_1d",
               "win_shift")


def read_cases(path):
    tokens = open(path).read().split()
    position = 0

    def take():
        nonlocal position
        position += 1
        return tokens[position - 1]

    cases = []
    for _ in range(int(take())):
        case = {"name": take()}
        for name in CASE_FIELDS:
            case[name] = int(take())
        if case["load_cir"]:
            size = FFT_SIZE[case["mode"]]
            pairs = np.array([int(take()) for _ in range(2 * size)], dtype=np.int64)
            case["cir"] = pairs.reshape(size, 2)
        case["kernel"] = [int(take()) for _ in range(2 * KERNEL_HALF + 1)]
        case["gain"] = [int(take()) for _ in range(64)]
        cases.append(case)
    if position != len(tokens):
        raise ValueError(f"{path}: {len(tokens) - position} tokens left over")
    return cases


def value_exponent(model):
    """Exponent of the list's values, one above the CIR's, in 6 bits."""
    return signed_exp(model.exponent + 1)


def tap_lines(model, shift=0, size=None):
    lines = [f"list {len(model.taps)} {model.exponent}"]
    lines += [f"tap {i} {(d + shift) % size if size else d} {v[0]} {v[1]}"
              for i, (d, v) in enumerate(model.taps)]
    return lines


def changed_lines(tag, before, after, size):
    differ = np.flatnonzero(np.any(before[:size] != after[:size], axis=1))
    return [f"{tag} {d} {after[d, 0]} {after[d, 1]}" for d in differ]


def expected_lines(cases, model=None, first_index=0):
    """The testbench dump that the specification gives for a list of cases."""
    model = model or TapEstimator()
    out, reports = [], []
    for index, case in enumerate(cases, first_index):
        mode = case["mode"]
        size = FFT_SIZE[mode]
        rd_set, wr_set = index % 2, 1 - index % 2
        out.append(f"case {case['name']}")
        if case["reset_before"]:
            model.reset()
        if case["load_cir"]:
            model.load(rd_set, case["cir"])
        start = model.sets[rd_set].copy()
        report = None

        snaps = []
        if case["search_op"] in (OP_SEARCH_GRID, OP_SEARCH_FULL):
            prefix = "dd_" if case["search_op"] == OP_SEARCH_FULL else ""
            report = model.search(case["search_op"], mode, case["tau_c"], case["tap_cap"],
                                  case["iter_cap"], case["search_win"], case[prefix + "thresh_start"],
                                  case[prefix + "thresh_fall"], case[prefix + "lse_thresh"],
                                  case["kernel"], rd_set, case["exp"],
                                  case[prefix + "fallback_level"], case["est_mode"], case["tau_c_1d"])
            for entry in report.log:
                out.append(f"iter {entry.index} {entry.delay} {entry.commit} "
                           f"{entry.value[0]} {entry.value[1]} {entry.lse}")
            out.append(f"search {report.taps} {report.iterations} {report.stop} {report.lse} "
                       f"{report.fallback}")
            out += changed_lines("rs", start, model.sets[rd_set], size)
            out += tap_lines(model)
            if (case["search_op"] == OP_SEARCH_GRID and case["snap_req"] and
                    (report.taps == 0 or report.fallback)):
                snaps.append(f"snapdone 0 {value_exponent(model)}")

        if case["run_values"]:
            model.values(mode, case["tau_c"], case["kernel"], case["gain"], rd_set)
            out += changed_lines("rv", start, model.sets[rd_set], size)
            out += tap_lines(model)

        if case["run_write"]:
            shift = case["win_shift"]
            model.write(mode, wr_set, shift)
            vector = model.sets[wr_set]
            for d in np.flatnonzero(np.any(vector[:size] != 0, axis=1)):
                out.append(f"w {d} {vector[d, 0]} {vector[d, 1]}")
            if shift != 0:
                out += tap_lines(model, shift, size)
            if case["snap_req"]:
                snaps += [f"snap {i} {(d + shift) % size} {v[0]} {v[1]}"
                          for i, (d, v) in enumerate(model.taps)]
                snaps.append(f"snapdone {len(model.taps)} {value_exponent(model)}")

        # Trial vector of an alias trial: the taps from span offset alias_from
        # on move one grid span earlier, values unchanged, and no snapshot
        if case["alias_from"] >= 0:
            span = GRID_SPAN[mode]
            span_start = (case["tau_c"] - (span >> 1)) % size
            trial = {}
            for d, v in model.taps:
                moved = (d - span_start) % size >= case["alias_from"]
                trial[(d - span) % size if moved else d] = v
            for d in sorted(trial):
                if trial[d][0] != 0 or trial[d][1] != 0:
                    out.append(f"t {d} {trial[d][0]} {trial[d][1]}")
        out += snaps
        reports.append(report)
    return out, reports
