"""Floating-point model of the channel estimation and equalization, following the unit chapters."""

from dataclasses import dataclass, field

import numpy as np

import dvbt

PILOT_LS_FACTOR = 0.75


@dataclass
class EstimatorConfig:
    """Register-level settings of the estimator, in floating-point units.

    Thresholds are magnitude measures and energies of the impulse response as
    np.fft.ifft gives it, so a unit path reads K/N at its delay. With
    threshold_unit set, the start thresholds are register counts worth
    threshold_unit each, and the threshold falls as the register does, by
    floor(T * fall) on the count. The search span of the decision-directed
    pass is search_window samples around tau_c, and the taps of the grid estimate
    outside it are kept. Without a grid estimate a span narrower than the grid
    span is not searched. kernel_half None subtracts the
    whole kernel instead of 33 samples. gain_table holds the 64 inverse gains
    of the grid taps when they come from a register table, and None computes
    them here.
    """

    est_mode: str = "2d"
    tau_c: float = 0.0
    tap_cap: int = 32
    iteration_cap: int = 48
    threshold_start: float = 0.0
    threshold_fall: float = 0.9
    lse_threshold: float = 0.0
    search_window: int = 8192
    kernel_half: int = 16
    gain_compensation: bool = True
    pilot_sweeps: int = 2
    dd_pass: bool = False
    dd_threshold_start: float = None
    dd_threshold_fall: float = None
    dd_lse_threshold: float = None
    threshold_unit: float = None
    gain_table: list = None
    dd_min_reliability_db: float = 3.0
    constellation: str = "64qam"
    noise_avg_shift: int = 0
    fallback_level: float = None
    dd_fallback_level: float = None
    # Unclamped centre of the one-dimensional interpolation, tau_c when None
    tau_c_1d: float = None


class Layout:
    """Carrier map of one mode from the position tables and the reference sequence."""

    def __init__(self, mode, positions_path=dvbt.POSITIONS):
        self.mode = mode
        self.fft_size = dvbt.FFT_SIZE[mode]
        self.count = dvbt.CARRIERS[mode]
        self.centre = (self.count - 1) // 2
        self.carriers = np.arange(self.count)
        self.bins = (self.carriers - self.centre) % self.fft_size
        self.offsets = self.carriers - self.centre
        continual, tps = dvbt.positions(mode, positions_path)
        self.continual = np.zeros(self.count, dtype=bool)
        self.continual[continual] = True
        self.tps = np.zeros(self.count, dtype=bool)
        self.tps[tps] = True
        self.reference = 1.0 - 2.0 * dvbt.reference_prbs(self.count)
        self.grid_count = (self.count - 1) // 3 + 1

    def scattered(self, phase):
        return self.carriers % 12 == 3 * phase

    def own_pilots(self, phase):
        return self.scattered(phase) | self.continual

    def data(self, phase):
        return ~(self.own_pilots(phase) | self.tps)


# Pilot LS and time interpolation

def pilot_ls(carriers, layout, phase):
    """LS value y / x at every boosted pilot of the symbol, NaN elsewhere."""
    values = np.full(layout.count, np.nan + 0j)
    own = layout.own_pilots(phase)
    values[own] = carriers[own] * layout.reference[own] * PILOT_LS_FACTOR
    return values


def time_interpolate(ls, phases, target, layout):
    """Values on the third-carrier grid of symbol target from the LS of its neighbours.

    ls[s] and phases[s] belong to consecutive symbols s. A grid position that is
    not an own pilot takes its writer t + r (the symbol with the next scattered
    pilot there) and the pilot four symbols before it, weighted 1 - r/4 and r/4.
    Without the earlier pilot it holds the writer's, and without a writer the
    earlier one.
    """
    grid = np.arange(layout.grid_count)
    carriers = 3 * grid
    values = np.empty(grid.size, dtype=complex)
    phase = phases[target]
    own = (grid % 4 == phase) | layout.continual[carriers]
    values[own] = ls[target][carriers[own]]

    for r in (1, 2, 3):
        select = ~own & ((grid - phase) % 4 == r)
        writer, earlier = target + r, target + r - 4
        newer = older = None
        if writer < len(ls):
            assert phases[writer] == (phase + r) % 4, "symbols must be consecutive"
            newer = ls[writer][carriers[select]]
        if earlier >= 0:
            older = ls[earlier][carriers[select]]
        if newer is not None and older is not None:
            values[select] = (r * older + (4 - r) * newer) / 4.0
        elif newer is not None:
            values[select] = newer
        elif older is not None:
            values[select] = older
        else:
            values[select] = 0.0
    return values


# Frequency interpolation

def lagrange(nodes, x):
    nodes = np.asarray(nodes, dtype=float)
    weights = []
    for t, node in enumerate(nodes):
        others = np.delete(nodes, t)
        weights.append(np.prod([(x - o) / (node - o) for o in others], axis=0))
    return np.array(weights)


def rotation(layout, tau):
    """exp(+j 2 pi (k - c) tau / N) per carrier, the centring turn before the filter."""
    return np.exp(2j * np.pi * layout.offsets * tau / layout.fft_size)


def frequency_interpolate(points, spacing, first, layout, tau_c):
    """Cubic Lagrange interpolation from filter points at carriers first + spacing j.

    Band edges use the first- and last-interval sets, carriers outside the
    points hold the nearest point, and the whole filter works on values turned
    to centre delay tau_c.
    """
    count = points.size
    point_carriers = first + spacing * np.arange(count)
    centred = points * rotation(layout, tau_c)[point_carriers]

    k = layout.carriers
    interval = np.floor_divide(k - first, spacing)
    x = ((k - first) % spacing) / spacing
    index = np.zeros((4, k.size), dtype=int)
    weight = np.zeros((4, k.size))

    inner = (interval >= 1) & (interval <= count - 3)
    index[:, inner] = interval[inner] + np.arange(-1, 3)[:, None]
    weight[:, inner] = lagrange([-1, 0, 1, 2], x[inner])
    first_set = interval == 0
    index[:, first_set] = np.arange(4)[:, None]
    weight[:, first_set] = lagrange([0, 1, 2, 3], x[first_set])
    last_set = interval == count - 2
    index[:, last_set] = count - 4 + np.arange(4)[:, None]
    weight[:, last_set] = lagrange([0, 1, 2, 3], 2.0 + x[last_set])
    before = interval < 0
    index[:, before] = 0
    weight[0, before] = 1.0
    after = interval >= count - 1
    index[:, after] = count - 1
    weight[0, after] = 1.0

    filtered = np.sum(weight * centred[index], axis=0)
    return filtered * np.conj(rotation(layout, tau_c))


def interpolator_gain(offset, spacing, fft_size):
    """In-phase gain of the inner cubic set for a path offset samples from tau_c.

    This is the mean of the per-phase gains, which is what the impulse
    response shows at the path's own delay.
    """
    total = 0.0
    for phi in range(spacing):
        x = phi / spacing
        nodes = np.array([-1, 0, 1, 2])
        w = lagrange(nodes, x)
        total += np.real(np.sum(w * np.exp(-2j * np.pi * (nodes * spacing - phi) * offset / fft_size)))
    return total / spacing


# Tap estimation

def kernel(layout, half=None):
    """Impulse response of one unit tap through the guard-band null, centred at index 0."""
    size = layout.fft_size
    n = np.arange(size)
    spectrum = np.zeros(size)
    spectrum[layout.bins] = 1.0
    values = np.real(np.fft.ifft(spectrum))
    if half is not None:
        signed = np.where(n >= size // 2, n - size, n)
        values = np.where(np.abs(signed) <= half, values, 0.0)
    return values


@dataclass
class SearchResult:
    delays: list = field(default_factory=list)
    values: list = field(default_factory=list)
    rejected: list = field(default_factory=list)
    lse: list = field(default_factory=list)
    iterations: int = 0
    stop: int = 0
    residual: np.ndarray = None
    fallback: bool = False


STOP_NO_CANDIDATE, STOP_TAP_CAP, STOP_LSE, STOP_ITER_CAP = 0, 1, 2, 3


def span_indices(start, length, size):
    return (int(np.floor(start)) + np.arange(int(length))) % size


def measure(values):
    """Magnitude measure of the search: the larger part plus half the smaller."""
    a, b = np.abs(values.real), np.abs(values.imag)
    return np.maximum(a, b) + 0.5 * np.minimum(a, b)


def tail_bound(delay, result, half, size):
    """Bound on the kernel tails that this search's committed taps leave at a delay.

    A tap v leaves at most |v| / (2D) at distance D beyond the kernel, taken as
    the measure of v over 2^(1 + floor(log2 D)).
    """
    bound = 0.0
    for tap_delay, value in zip(result.delays, result.values):
        distance = min((delay - tap_delay) % size, (tap_delay - delay) % size)
        if distance > half:
            bound += float(measure(np.array([value]))[0]) / 2.0 ** distance.bit_length()
    return bound


def tap_search(cir, span, shape, config):
    """Iterative search on the residual impulse response within the span.

    A candidate is a peak of the magnitude measure along the span (a first
    difference above zero followed by one at or below zero, with the samples
    just outside the span as neighbours), at or above the threshold and not
    picked before. The strongest candidate gets its single-tap LS value, and it
    is committed only if subtracting the kernel lowers the residual energy in
    the span and its measure is above the tail bound of the taps committed
    before it. The threshold falls after every iteration.
    """
    size = cir.size
    centre = shape[0]
    support = np.flatnonzero(shape)
    half = int(np.max(np.minimum(support, size - support)))
    in_span = np.zeros(size, dtype=bool)
    in_span[span] = True
    around = np.concatenate([[(span[0] - 1) % size], span, [(span[-1] + 1) % size]])
    residual = cir.copy()
    result = SearchResult()
    lse = float(np.sum(np.abs(residual[span]) ** 2))
    result.lse.append(lse)
    counted_threshold = config.threshold_unit is not None
    threshold = config.threshold_start
    history = np.zeros(size, dtype=bool)
    tap_cap = min(config.tap_cap, 32)
    iteration_cap = min(config.iteration_cap, 48)
    if tap_cap == 0 or iteration_cap == 0:
        result.stop = STOP_TAP_CAP if tap_cap == 0 else STOP_ITER_CAP
        result.residual = residual
        return result

    while True:
        magnitude = measure(residual[around])
        difference = np.diff(magnitude)
        peaks = (difference[:-1] > 0) & (difference[1:] <= 0)
        level = threshold * config.threshold_unit if counted_threshold else threshold
        peaks &= (magnitude[1:-1] >= level) & ~history[span]
        if not np.any(peaks):
            result.stop = STOP_NO_CANDIDATE
            break

        position = int(np.argmax(np.where(peaks, magnitude[1:-1], -1.0)))
        delay = int(span[position])
        value = residual[delay] / centre
        touched = (delay + support) % size
        counted = touched[in_span[touched]]
        before = residual[counted]
        after = before - value * shape[(counted - delay) % size]
        change = float(np.sum(np.abs(after) ** 2) - np.sum(np.abs(before) ** 2))
        if change < 0.0 and magnitude[position + 1] > tail_bound(delay, result, half, size):
            residual[touched] -= value * shape[support]
            lse += change
            result.delays.append(delay)
            result.values.append(value)
        else:
            result.rejected.append(delay)
        history[delay] = True
        threshold *= config.threshold_fall
        if counted_threshold:
            threshold = float(np.floor(threshold))
        result.iterations += 1
        result.lse.append(lse)

        if len(result.delays) == tap_cap:
            result.stop = STOP_TAP_CAP
            break
        if lse < config.lse_threshold:
            result.stop = STOP_LSE
            break
        if result.iterations == iteration_cap:
            result.stop = STOP_ITER_CAP
            break

    result.residual = residual
    return result


def falls_back(result, level):
    """A search that committed taps, did not stop on its LSE threshold and left the LSE at or above the level."""
    if not level or not result.delays:
        return False
    return result.stop != STOP_LSE and result.lse[-1] >= level


def beyond_reach(delays, centre, size):
    """A delay N/64 or more (circular) from the centre, further out than own pilots 12 carriers apart hold."""
    offsets = (np.asarray(delays, dtype=int) - int(round(centre))) % size
    return bool(np.any(64 * np.minimum(offsets, size - offsets) >= size))


def reestimate(result, shape):
    """Every tap once, strongest first, with the others removed."""
    if not result.delays:
        return
    size = result.residual.size
    support = np.flatnonzero(shape)
    residual = result.residual
    strength = measure(np.array(result.values))
    order = sorted(range(len(result.delays)), key=lambda i: (-strength[i], i))
    for tap in order:
        delay = result.delays[tap]
        where = (delay + support) % size
        residual[where] += result.values[tap] * shape[support]
        result.values[tap] = residual[delay] / shape[0]
        residual[where] -= result.values[tap] * shape[support]


def signed_delay(delay, size):
    return delay - size if delay >= size // 2 else delay


def taps_to_response(delays, values, layout):
    if not delays:
        return np.zeros(layout.count, dtype=complex)
    phase = -2j * np.pi * np.outer(layout.offsets, np.array(delays)) / layout.fft_size
    return np.exp(phase) @ np.array(values)


def to_cir(response, layout):
    spectrum = np.zeros(layout.fft_size, dtype=complex)
    spectrum[layout.bins] = response
    return np.fft.ifft(spectrum)


def pilot_sweeps(delays, values, ls, own, layout, sweeps):
    """Single-tap LS of every tap on the symbol's own pilots with the others removed.

    The taps are visited in list order, sweeps times over, from the values given.
    """
    carriers = np.flatnonzero(own)
    offsets = layout.offsets[carriers]
    steer = np.exp(-2j * np.pi * np.outer(offsets, np.array(delays)) / layout.fft_size)
    values = np.array(values, dtype=complex)
    target = ls[carriers]
    for _ in range(sweeps):
        for tap in range(len(delays)):
            others = steer @ values - steer[:, tap] * values[tap]
            values[tap] = np.mean((target - others) * np.conj(steer[:, tap]))
    return list(values)


# Equalization

def slice_points(points, constellation):
    levels, divisor = dvbt.CONSTELLATIONS[constellation]

    def axis(values):
        index = np.clip(np.floor((values * divisor + levels) / 2.0), 0, levels - 1)
        return (2.0 * index - (levels - 1)) / divisor

    return axis(points.real) + 1j * axis(points.imag)


def _slicer_powers(levels, divisor, snr):
    """Expected decided and decision-error power per point at Es/N0 snr (arrays)."""
    sigma = np.sqrt(0.5 / snr)[:, None]
    points = (2.0 * np.arange(levels) - (levels - 1)) / divisor
    step = 2.0 / divisor
    grid = np.linspace(-12.0, 12.0, 4801)
    weight = np.exp(-0.5 * grid ** 2)
    weight /= weight.sum()
    decided = np.zeros(snr.size)
    error = np.zeros(snr.size)
    for sent in points:
        z = sent + sigma * grid
        index = np.clip(np.floor((z - points[0]) / step + 0.5), 0, levels - 1)
        level = points[0] + step * index
        decided += (level ** 2 * weight).sum(axis=1)
        error += ((z - level) ** 2 * weight).sum(axis=1)
    return 2.0 * decided / levels, 2.0 * error / levels


_CORRECTION_CURVES = {}


def noise_correction(constellation, mer):
    """True noise over the decision-error power that the slicer measures at a measured MER.

    A wrong decision hides part of the noise. The curve is the one the
    equalizer's table samples, here in floating point on a sum over the
    Gaussian and interpolated in the MER, without the table's steps.
    """
    if constellation not in _CORRECTION_CURVES:
        levels, divisor = dvbt.CONSTELLATIONS[constellation]
        snr = 10.0 ** (np.arange(-400, 1201) / 200.0)
        decided, error = _slicer_powers(levels, divisor, snr)
        _CORRECTION_CURVES[constellation] = (np.log(decided / error), np.log(1.0 / (snr * error)))
    measured, gain = _CORRECTION_CURVES[constellation]
    return float(np.exp(np.interp(np.log(max(mer, 1e-30)), measured, gain)))


@dataclass
class SymbolResult:
    target: int
    h_interp: np.ndarray
    h1: np.ndarray
    h2: np.ndarray
    estimate: np.ndarray
    equalized: np.ndarray
    decisions: np.ndarray
    reliability_db: np.ndarray
    noise: float
    mer_db: float
    first: SearchResult = None
    second: SearchResult = None


class FloatReceiver:
    """Estimation and equalization of every symbol that has three successors.

    The input is the received carriers after the FFT, in carrier order, on the
    scale where a unit carrier through a unit channel reads 1.
    """

    def __init__(self, mode, config, positions_path=dvbt.POSITIONS):
        self.layout = Layout(mode, positions_path)
        self.config = config
        self.shape = kernel(self.layout, config.kernel_half)
        self.noise = None

    def grid_span(self):
        """N/3 samples (rounded up) centred on tau_c, the span the third-carrier grid represents."""
        size = self.layout.fft_size
        length = -(-size // 3)
        return span_indices(round(self.config.tau_c) - (length >> 1), length, size)

    def full_span(self):
        size = self.layout.fft_size
        length = min(self.config.search_window, size)
        return span_indices(round(self.config.tau_c) - (length >> 1), length, size)

    def write_taps(self, search, compensate):
        """Tap list as written, grid taps divided by the interpolator gain at their distance.

        The inverse gain comes from a 64-entry table over bins of 2^G samples of
        distance from tau_c (G = 5 in 8K, 3 in 2K), taken at the start of each bin
        and interpolated linearly between neighbouring entries.
        """
        delays, values = list(search.delays), list(search.values)
        if compensate:
            size = self.layout.fft_size
            shift = 5 if size == 8192 else 3
            table = self.config.gain_table

            def entry(word):
                if table is not None:
                    return table[word]
                return 1.0 / interpolator_gain(word << shift, 3, size)

            for index, delay in enumerate(delays):
                distance = abs(signed_delay((delay - round(self.config.tau_c)) % size, size))
                word = min(distance >> shift, 63)
                inverse = entry(word)
                if word < 63:
                    inverse += (entry(word + 1) - inverse) * (distance % (1 << shift)) / (1 << shift)
                values[index] *= inverse
        return delays, values

    def centre_1d(self):
        return self.config.tau_c if self.config.tau_c_1d is None else self.config.tau_c_1d

    def estimate(self, carriers, phases, target):
        layout, config = self.layout, self.config
        size = layout.fft_size
        ls = [pilot_ls(c, layout, p) for c, p in zip(carriers, phases)]
        phase = phases[target]
        own = layout.own_pilots(phase)

        grid = time_interpolate(ls, phases, target, layout)
        h_grid = frequency_interpolate(grid, 3, 0, layout, config.tau_c)
        h_grid[own] = ls[target][own]
        if config.est_mode == "2d":
            h_interp = h_grid
        else:
            first_point = 3 * phase
            points = ls[target][first_point::12]
            h_interp = frequency_interpolate(points, 12, first_point, layout, config.tau_c)
            h_interp[own] = ls[target][own]

        first = second = None
        h1 = h_interp
        if config.tap_cap > 0:
            first = tap_search(to_cir(h_grid, layout), self.grid_span(), self.shape, config)
            first.fallback = falls_back(first, config.fallback_level) and not (
                config.est_mode == "1d" and beyond_reach(first.delays, self.centre_1d(), size))
            kept = bool(first.delays) and not first.fallback
            if kept and config.est_mode == "1d":
                delays = list(first.delays)
                values = pilot_sweeps(delays, np.zeros(len(delays)), ls[target], own, layout,
                                      config.pilot_sweeps)
                h1 = taps_to_response(delays, values, layout)
            elif kept:
                reestimate(first, self.shape)
                delays, values = self.write_taps(first, config.gain_compensation)
                h1 = taps_to_response(delays, values, layout)

        h2 = h1
        if config.tap_cap > 0 and config.dd_pass:
            y = carriers[target]
            reliability = self.reliability_db(h1)
            decided = slice_points(y / np.where(h1 == 0, 1, h1), config.constellation)
            pseudo = h1.copy()
            usable = layout.data(phase) & (reliability >= config.dd_min_reliability_db)
            pseudo[usable] = y[usable] / decided[usable]
            pseudo[own] = ls[target][own]
            # One register set serves both searches unless the decision-directed values are given
            second_config = EstimatorConfig(**vars(config))
            if config.dd_threshold_start is not None:
                second_config.threshold_start = config.dd_threshold_start
            if config.dd_threshold_fall is not None:
                second_config.threshold_fall = config.dd_threshold_fall
            if config.dd_lse_threshold is not None:
                second_config.lse_threshold = config.dd_lse_threshold
            # The search keeps the taps of the grid estimate outside its span,
            # and they count against the cap
            span = self.full_span()
            kept = []
            if first is not None and first.delays and not first.fallback:
                inside = set(int(d) for d in span)
                kept = [d for d in first.delays if d not in inside]
            second_config.tap_cap = max(0, min(config.tap_cap, 32) - len(kept))
            # Without the grid estimate a span narrower than the grid span is not searched
            if (not first.delays or first.fallback) and len(span) < len(self.grid_span()):
                second_config.tap_cap = 0
            second = tap_search(to_cir(pseudo, layout), span, self.shape, second_config)
            second.fallback = falls_back(second, config.dd_fallback_level) and not (
                config.est_mode == "1d" and beyond_reach(kept + list(second.delays), self.centre_1d(),
                                                         size))
            if second.delays and kept:
                second.delays = kept + second.delays
                second.values = [0j] * len(kept) + list(second.values)
            reestimate(second, self.shape)
            # A fallback of the second search drops the first list too, because
            # its own commits have replaced it
            if second.fallback:
                h2 = h_interp
            elif second.delays:
                h2 = taps_to_response(second.delays, second.values, layout)

        return h_interp, h1, h2, first, second

    def reliability_db(self, estimate):
        # Before the first noise update the equalizer assumes 2^20 per carrier on its 2^13 scale
        noise = self.noise if self.noise is not None else 2.0 ** -6
        return 10.0 * np.log10(np.maximum(np.abs(estimate) ** 2, 1e-30) / noise)

    def equalize(self, y, estimate, phase):
        layout, config = self.layout, self.config
        data = layout.data(phase)
        safe = np.where(estimate == 0, 1, estimate)
        equalized = np.where(estimate == 0, 0, y / safe)
        decisions = slice_points(equalized, config.constellation)
        signal = np.sum(np.abs(decisions[data]) ** 2)
        distortion = np.sum(np.abs(equalized[data] - decisions[data]) ** 2)
        mer = 10.0 * np.log10(signal / max(distortion, 1e-30))
        error = np.abs(y[data] - estimate[data] * decisions[data]) ** 2
        symbol_noise = float(np.mean(error)) * noise_correction(
            config.constellation, signal / max(distortion, 1e-30))
        if self.noise is None:
            self.noise = symbol_noise
        reliability = self.reliability_db(estimate)
        shift = config.noise_avg_shift
        self.noise = self.noise + (symbol_noise - self.noise) / 2 ** shift
        return equalized, decisions, reliability, mer

    def run(self, carriers, phases):
        results = []
        for target in range(len(carriers) - 3):
            h_interp, h1, h2, first, second = self.estimate(carriers, phases, target)
            estimate = h2
            equalized, decisions, reliability, mer = self.equalize(
                carriers[target], estimate, phases[target])
            results.append(SymbolResult(target, h_interp, h1, h2, estimate, equalized, decisions,
                                        reliability, self.noise, mer, first, second))
        return results
