"""RTL against the floating-point model on the received carriers of a recorded top-level run."""

import sys
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))
import dvbt  # noqa: E402
import float_model  # noqa: E402

CARRIER_UNIT = 8192.0
OUTPUT_UNIT = 512.0

# The float equalizer saturates I and Q where the output format does, because
# a carrier in a deep fade would otherwise decide the MER on its own
OUTPUT_LIMIT = 2047.0 / OUTPUT_UNIT
MODES = {0: "2k", 1: "8k"}
CONSTELLATIONS = {0: "qpsk", 1: "16qam", 2: "64qam", 3: "64qam"}

# Register units of the tap search on the impulse response that np.fft.ifft
# gives, where a unit path reads K/N: TAP_THRESH.START counts 2^8 and
# LSE_THRESH 2^32 on the carrier scale, where a unit path reads 8,192 K
THRESHOLD_LSB = 2.0 ** 8 / CARRIER_UNIT
LSE_LSB = 2.0 ** 32 / CARRIER_UNIT ** 2
GAIN_ONE = 16384.0

# FALLBACK levels count 2^32 on the carrier scale in 2K and 2^36 in 8K
FALLBACK_UNIT_LOG2 = {"2k": 32, "8k": 36}
SWEEP_LIMIT = 12

# Data carriers per symbol that the equalizer divides the noise sum by, and the
# noise it assumes before its first update (2^20 on the carrier scale)
NOMINAL_DATA = {"2k": 1512, "8k": 6048}
INITIAL_NOISE = 2.0 ** 20 / CARRIER_UNIT ** 2

# The specification's bound on MSE and MER against the float model, and the
# same 0.5 dB on reliability at 2 LSB per dB
BOUND_DB = 0.5
RELIABILITY_LSB_PER_DB = 2.0


# Degree of the smooth correction in the truth fit
TRUTH_DEGREE = 8

# A matched record must fit the received carriers this much better than its
# neighbouring records do
RECORD_MARGIN_DB = 3.0

# Ideal reception adds, to the AWGN, the resampler error that changes with
# the fractional delay (the front-end chapter's -36.7 dB rms) and an upper
# bound on inter-carrier interference from Doppler, (pi fd)^2 / 3 of the
# signal for a maximum Doppler of fd carrier spacings
FRONT_END_DB = -36.7
NOISE_SEED = 5


@dataclass
class Run:
    name: str = ""
    channel: str = ""
    mode: str = "2k"
    guard_divisor: int = 0
    snr_db: float = 0.0
    constellation: str = "64qam"
    est_1d: bool = False
    avg_shift: int = 4
    doppler_hz: float = 0.0
    tap_cap: int = 0
    dd_pass: bool = False
    iteration_cap: int = 0
    search_window: int = 0
    threshold_start: int = 0
    threshold_fall: int = 0
    lse_threshold: int = 0
    reliability_min: int = 0
    sweeps: int = 1
    dd_threshold_start: int = 0
    dd_threshold_fall: int = 0
    dd_lse_threshold: int = 0
    fallback_level: int = None
    dd_fallback_level: int = None
    gain_words: list = None
    received: dict = field(default_factory=dict)
    centre: dict = field(default_factory=dict)
    centre_1d: dict = field(default_factory=dict)
    estimate: dict = field(default_factory=dict)
    outputs: dict = field(default_factory=dict)
    sent: dict = field(default_factory=dict)
    taps: dict = field(default_factory=dict)


def pairs(values, scale):
    values = np.array(values, dtype=float)
    return (values[0::2] + 1j * values[1::2]) / scale


def carrier_scale(words, exponent):
    """Estimate words of exponent E on the carrier scale, by the interface's estimate-scale rule."""
    limit = (1 << 17) - 1
    if exponent < 0:
        scaled = (words + (1 << (-exponent - 1))) >> -exponent
    else:
        scaled = words << exponent
    return np.clip(scaled, -limit, limit)


def read_record(path):
    run = Run()
    header = False
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        fields = line.split()
        if not fields:
            continue
        kind, rest = fields[0], fields[1:]
        if kind == "P":
            run.name, run.channel = rest[0], rest[1]
            run.mode = MODES[int(rest[2])]
            run.guard_divisor = int(rest[3])
            run.snr_db = float(rest[4])
            run.constellation = CONSTELLATIONS[int(rest[5])]
            run.est_1d = rest[6] == "1"
            run.avg_shift = int(rest[7])
            run.doppler_hz = float(rest[8])
            run.tap_cap = int(rest[9])
            run.dd_pass = rest[10] == "1"
            (run.iteration_cap, run.search_window, run.threshold_start, run.threshold_fall,
             run.lse_threshold, run.reliability_min, run.sweeps) = (int(v) for v in rest[11:18])
            run.dd_threshold_start, run.dd_threshold_fall, run.dd_lse_threshold = (
                int(v) for v in rest[18:21])
            if len(rest) >= 23:
                run.fallback_level, run.dd_fallback_level = int(rest[21]), int(rest[22])
            header = True
        elif kind == "G":
            count = int(rest[0])
            run.gain_words = [int(v) for v in rest[1:]]
            if len(run.gain_words) != count:
                raise ValueError(f"{path}:{number}: {len(run.gain_words)} gain words, {count} announced")
        elif kind == "Y":
            tag, _, phase, window, epoch = (int(v) for v in rest[:5])
            run.received[tag] = (phase, window, epoch, pairs(rest[5:], CARRIER_UNIT))
        elif kind == "F":
            tag, tau, est_mode = (int(v) for v in rest[:3])
            tau %= 8192
            run.centre.setdefault(tag, (tau - 8192 if tau >= 4096 else tau, est_mode))
        elif kind == "U":
            tag, tau = int(rest[0]), int(rest[1]) % 8192
            run.centre_1d.setdefault(tag, tau - 8192 if tau >= 4096 else tau)
        elif kind == "H":
            tag, valid, noise, exponent = int(rest[0]), rest[1] == "1", int(rest[2]), int(rest[3])
            words = carrier_scale(np.array(rest[4:], dtype=np.int64), exponent)
            run.estimate[tag] = (valid, noise, pairs(words, CARRIER_UNIT))
        elif kind == "O":
            tag, record, count = (int(v) for v in rest[:3])
            words = np.array(rest[3:], dtype=int).reshape(-1, 3)
            if words.shape[0] != count:
                raise ValueError(f"{path}:{number}: {words.shape[0]} output carriers, {count} announced")
            run.outputs[tag] = (record, (words[:, 0] + 1j * words[:, 1]) / OUTPUT_UNIT, words[:, 2])
        elif kind == "X":
            record, count = int(rest[0]), int(rest[1])
            values = pairs(rest[2:], 1.0)
            if values.size != count:
                raise ValueError(f"{path}:{number}: {values.size} sent carriers, {count} announced")
            run.sent[record] = values
        elif kind == "C":
            record, count = int(rest[0]), int(rest[1])
            values = np.array(rest[2:], dtype=float).reshape(count, 3)
            run.taps[record] = (values[:, 0].astype(int), values[:, 1] + 1j * values[:, 2])
        else:
            raise ValueError(f"{path}:{number}: unknown line kind {kind}")
    if not header:
        raise ValueError(f"{path}: no parameter line")
    return run


def path_shape(delays, gains, layout):
    return np.exp(-2j * np.pi * np.outer(layout.offsets, delays) / layout.fft_size) @ gains


@dataclass
class Fit:
    """Timing, gain and smooth band correction that turn the recorded paths into what a window saw."""

    tau: float
    gain: complex
    coefficients: np.ndarray

    def apply(self, shape, layout):
        turn = np.exp(-2j * np.pi * layout.offsets * self.tau / layout.fft_size)
        band = np.vander(layout.offsets / (layout.count / 2.0), TRUTH_DEGREE + 1)
        return self.gain * np.conj(turn) * shape * (band @ self.coefficients)


def fit_truth(received, sent, shape, layout):
    """Least-squares fit over every active carrier of the window timing, the gain and the band correction.

    The timing covers the window position and the fractional sampling phase,
    the gain the common phase and the front-end scale, and the correction of
    degree TRUTH_DEGREE the response of the resampler. The 11 complex
    parameters cost about 11/K of the noise (-22 dB in 2K).
    """
    size = layout.fft_size
    offsets = layout.offsets
    product = received * np.conj(sent * shape)
    weight = np.abs(sent * shape) ** 2

    # Coarse timing from a zero-padded transform, then a parabolic step
    points = 16 * size
    spread = np.zeros(points, dtype=complex)
    np.add.at(spread, offsets % points, product)
    score = np.abs(np.fft.fft(spread))
    peak = int(np.argmax(score))
    left, middle, right = score[(peak - 1) % points], score[peak], score[(peak + 1) % points]
    curve = left - 2.0 * middle + right
    step = 0.5 * (left - right) / curve if curve else 0.0
    tau = (peak + step) * size / points
    turn = np.exp(-2j * np.pi * offsets * tau / size)
    gain = np.sum(product * turn) / np.sum(weight)
    fitted = gain * np.conj(turn) * shape

    # Smooth correction, weighted by the carrier amplitude through the fit
    band = np.vander(offsets / (layout.count / 2.0), TRUTH_DEGREE + 1)
    amplitude = np.abs(sent * fitted)
    usable = amplitude > 0
    coefficients = np.linalg.lstsq(band[usable] * amplitude[usable, None],
                                   received[usable] / (sent[usable] * fitted[usable]) * amplitude[usable],
                                   rcond=None)[0]
    return Fit(tau, gain, coefficients)


def fitted_truth(received, sent, delays, gains, layout):
    """Channel that the window saw: the recorded paths through the fitted timing, gain and band."""
    shape = path_shape(delays, gains, layout)
    return fit_truth(received, sent, shape, layout).apply(shape, layout)


def decibels(value):
    return 10.0 * np.log10(max(value, 1e-30))


def reliability_lsb(power, noise):
    """Reliability words of the log scale for channel powers over one noise value."""
    ratio = np.where(power > 0, power / noise, 1e-30)
    return np.clip(np.floor(RELIABILITY_LSB_PER_DB * 10.0 * np.log10(ratio) + 0.5), 0, 255)


def reliability_floor_db(minimum):
    """Lowest channel-to-noise ratio in dB whose reliability word reaches REL_MIN.

    The word rounds 2 LSB per dB half up and is clamped at 0, so REL_MIN 0
    takes every carrier.
    """
    if minimum <= 0:
        return -np.inf
    return (minimum - 0.5) / RELIABILITY_LSB_PER_DB


def rotate_into(values, window_from, window_to, layout):
    shift = (window_to - window_from) % layout.fft_size
    return values * np.exp(2j * np.pi * layout.offsets * shift / layout.fft_size)


@dataclass
class Figures:
    targets: list = field(default_factory=list)
    genie_mer_db: float = 0.0
    residual_db: float = 0.0
    mer_ideal_db: float = 0.0
    mse_rtl_db: float = 0.0
    mse_float_db: float = 0.0
    mer_rtl_db: float = 0.0
    mer_float_db: float = 0.0
    reliability_float_lsb: float = 0.0
    reliability_scale_lsb: float = 0.0
    reliability_truth_lsb: float = 0.0
    reliability_channel_lsb: float = 0.0
    unclamped_carriers: int = 0
    noise_low_db: float = 0.0
    noise_awgn_db: float = 0.0
    decision_errors: float = 0.0
    problems: list = field(default_factory=list)
    float_reliability: dict = field(default_factory=dict)


def span_of(run, tag):
    # The tap path searches the two-dimensional grid in both modes
    return list(range(-3, 4)) if grid_interpolation(run) else [0]


def grid_interpolation(run):
    return not run.est_1d or run.tap_cap > 0


def targets_of(run):
    """Output tags whose estimate the float model can form from recorded carriers.

    The two-dimensional grid needs the three symbols on each side in the same
    epoch, because pilots from another epoch are never interpolated, and the
    ideal reception needs the transmitted carriers and paths of each.
    """
    chosen = []
    for tag in sorted(run.outputs):
        if tag not in run.received or tag not in run.estimate or tag not in run.centre:
            continue
        record = run.outputs[tag][0]
        if record < 0:
            continue
        epoch = run.received[tag][2]
        if any(tag + d not in run.received or run.received[tag + d][2] != epoch or
               record + d not in run.sent or record + d not in run.taps for d in span_of(run, tag)):
            continue
        chosen.append(tag)
    return chosen


def interference(run):
    """Noise that ideal reception adds to the AWGN, relative to a unit signal."""
    doppler = run.doppler_hz * float_model.Layout(run.mode).fft_size * 7e-6 / 64.0
    return 10.0 ** (FRONT_END_DB / 10.0) + (np.pi * doppler) ** 2 / 3.0


def compare(run):
    layout = float_model.Layout(run.mode)
    variance = 10.0 ** (-run.snr_db / 10.0)
    figures = Figures(targets=targets_of(run))

    taps = run.tap_cap > 0
    if taps and (run.gain_words is None or len(run.gain_words) != 64):
        figures.problems.append("the tap search runs without a recorded gain table")
        return figures
    if run.dd_pass and not taps:
        figures.problems.append("decision-directed pass without the tap search")
        return figures
    if taps and (run.fallback_level is None or run.dd_fallback_level is None):
        figures.problems.append("the record does not give the FALLBACK levels")
        return figures
    if not figures.targets:
        figures.problems.append("no output symbol has the recorded neighbours the float model needs")
        return figures

    # The search thresholds stay register counts, because the threshold falls
    # by truncation on the count, and the float model scales them to its own
    # impulse response. The gain table is a register table like the others.
    size = layout.fft_size
    fallback_lsb = 2.0 ** FALLBACK_UNIT_LOG2[run.mode] / CARRIER_UNIT ** 2 / size ** 2
    config = float_model.EstimatorConfig(
        est_mode="1d" if run.est_1d else "2d", tap_cap=run.tap_cap, iteration_cap=run.iteration_cap,
        threshold_start=float(run.threshold_start), threshold_fall=run.threshold_fall / 65536.0,
        lse_threshold=run.lse_threshold * LSE_LSB / size ** 2,
        dd_threshold_start=float(run.dd_threshold_start),
        dd_threshold_fall=run.dd_threshold_fall / 65536.0,
        dd_lse_threshold=run.dd_lse_threshold * LSE_LSB / size ** 2,
        threshold_unit=THRESHOLD_LSB / size,
        gain_table=[w / GAIN_ONE for w in run.gain_words] if run.gain_words else None,
        search_window=run.search_window, gain_compensation=True,
        pilot_sweeps=min(max(run.sweeps, 1), SWEEP_LIMIT),
        dd_pass=run.dd_pass, dd_min_reliability_db=reliability_floor_db(run.reliability_min),
        constellation=run.constellation, noise_avg_shift=run.avg_shift,
        fallback_level=(run.fallback_level or 0) * fallback_lsb,
        dd_fallback_level=(run.dd_fallback_level or 0) * fallback_lsb)
    receiver = float_model.FloatReceiver(run.mode, config)
    totals = dict.fromkeys((
        "signal", "genie", "rtl", "float", "ideal", "mse_rtl", "mse_float", "carriers", "symbols",
        "rel_float", "rel_scale", "rel_truth", "rel_channel", "unclamped", "noise_low", "noise_awgn",
        "noise_symbols", "wrong", "residual"), 0.0)
    noise_rng = np.random.default_rng(NOISE_SEED)
    noise_state = None
    previous = None

    for tag in figures.targets:
        phase, window, _, received = run.received[tag]
        record, output, reliability = run.outputs[tag]
        valid, noise_sum, estimate_rtl = run.estimate[tag]
        tau, est_mode = run.centre[tag]
        if est_mode != int(not grid_interpolation(run)):
            figures.problems.append(f"tag {tag}: estimation mode {est_mode} in the first "
                                    f"interpolation, {int(not grid_interpolation(run))} expected")
        data = layout.data(phase)
        if output.size != np.count_nonzero(data):
            figures.problems.append(f"tag {tag}: {output.size} output carriers, "
                                    f"{np.count_nonzero(data)} data carriers")
            continue

        # Noise of the float equalizer, taken over from the RTL's at the start
        # of every run of consecutive targets. The decision-directed pass of
        # the float model reads it for its reliability limit.
        noise_rtl = noise_sum / CARRIER_UNIT ** 2 / NOMINAL_DATA[run.mode] if valid else INITIAL_NOISE
        if previous is None or tag != previous + 1:
            noise_state = noise_rtl * NOMINAL_DATA[run.mode]
            noise_first = not valid
        noise_float = INITIAL_NOISE if noise_first else noise_state / NOMINAL_DATA[run.mode]
        receiver.noise = noise_float

        # Float estimate on the same received carriers, turned into this window
        receiver.config.tau_c = tau
        receiver.config.tau_c_1d = run.centre_1d.get(tag)
        span = [tag + d for d in span_of(run, tag)]
        carriers = [rotate_into(run.received[s][3], run.received[s][1], window, layout) for s in span]
        phases = [run.received[s][0] for s in span]
        target = span.index(tag)
        estimate_float = receiver.estimate(carriers, phases, target)[2]

        # Truth, and the neighbouring records that must fit worse
        sent = run.sent[record]
        truth = fitted_truth(received, sent, *run.taps[record], layout)
        x = sent[data]
        y = received[data]
        effective = float(np.mean(np.abs(y - truth[data] * x) ** 2))
        for other in (record - 1, record + 1):
            if other in run.sent and other in run.taps:
                wrong = fitted_truth(received, run.sent[other], *run.taps[other], layout)
                misfit = float(np.mean(np.abs(received - wrong * run.sent[other])[data] ** 2))
                if decibels(misfit / effective) < RECORD_MARGIN_DB:
                    figures.problems.append(
                        f"tag {tag}: record {other} fits the received carriers within "
                        f"{decibels(misfit / effective):.1f} dB of record {record}, so the "
                        "output may be matched to the wrong symbol")
        totals["signal"] += np.sum(np.abs(x) ** 2)
        totals["genie"] += np.sum(np.abs(y / truth[data] - x) ** 2)

        # Float model on ideal reception of the same paths at the nominal SNR,
        # every symbol of the span seen with the target's timing and gain
        target_fit = fit_truth(received, sent, path_shape(*run.taps[record], layout), layout)
        ideal = []
        for d in span_of(run, tag):
            channel = target_fit.apply(path_shape(*run.taps[record + d], layout), layout)
            scale = np.sqrt((variance + interference(run)) / 2.0)
            noise = scale * (noise_rng.standard_normal(layout.count) +
                             1j * noise_rng.standard_normal(layout.count))
            ideal.append(channel * run.sent[record + d] + noise)
        estimate_ideal = receiver.estimate(ideal, phases, target)[2][data]
        safe = np.where(estimate_ideal == 0, 1, estimate_ideal)
        z_ideal = np.where(estimate_ideal == 0, 0, ideal[target][data] / safe)
        z_ideal = np.clip(z_ideal.real, -OUTPUT_LIMIT, OUTPUT_LIMIT) + \
            1j * np.clip(z_ideal.imag, -OUTPUT_LIMIT, OUTPUT_LIMIT)
        totals["ideal"] += np.sum(np.abs(z_ideal - x) ** 2)

        # Estimates and outputs
        h_rtl, h_float = estimate_rtl[data], estimate_float[data]
        safe = np.where(h_float == 0, 1, h_float)
        z_float = np.where(h_float == 0, 0, y / safe)
        z_float = np.clip(z_float.real, -OUTPUT_LIMIT, OUTPUT_LIMIT) + \
            1j * np.clip(z_float.imag, -OUTPUT_LIMIT, OUTPUT_LIMIT)
        totals["rtl"] += np.sum(np.abs(output - x) ** 2)
        totals["float"] += np.sum(np.abs(z_float - x) ** 2)
        totals["mse_rtl"] += np.sum(np.abs(h_rtl - truth[data]) ** 2)
        totals["mse_float"] += np.sum(np.abs(h_float - truth[data]) ** 2)
        totals["carriers"] += x.size
        totals["symbols"] += 1

        # Noise update of the float equalizer
        decided = float_model.slice_points(z_float, run.constellation)
        measured_mer = np.sum(np.abs(decided) ** 2) / max(np.sum(np.abs(z_float - decided) ** 2), 1e-30)
        errors = float(np.sum(np.abs(y - h_float * decided) ** 2)) * float_model.noise_correction(
            run.constellation, measured_mer)
        if noise_first:
            noise_state = errors
            noise_first = False
        else:
            noise_state += (errors - noise_state) / 2.0 ** run.avg_shift
        previous = tag

        # Reliability of the float equalizer, the interface's log scale in
        # floating point on the RTL's own estimate and noise, and the true
        # channel power over the true noise. The distance to the truth splits
        # into the noise estimate's error and the channel estimate's, which
        # belong to the estimators and not to the scale.
        rel_float = reliability_lsb(np.abs(h_float) ** 2, noise_float)
        figures.float_reliability[tag] = rel_float
        rel_scale = reliability_lsb(np.abs(h_rtl) ** 2, noise_rtl)
        rel_truth = reliability_lsb(np.abs(truth[data]) ** 2, effective)
        unclamped = (reliability > 0) & (reliability < 255) & (rel_scale > 0) & (rel_scale < 255) & \
            (rel_truth > 0) & (rel_truth < 255)
        channel_part = RELIABILITY_LSB_PER_DB * 10.0 * np.log10(
            np.abs(h_rtl[unclamped]) ** 2 / np.abs(truth[data][unclamped]) ** 2)
        totals["rel_float"] += np.sum(reliability - rel_float)
        totals["rel_scale"] += np.sum(reliability[unclamped] - rel_scale[unclamped])
        totals["rel_truth"] += np.sum(reliability[unclamped] - rel_truth[unclamped])
        totals["rel_channel"] += np.sum(channel_part)
        totals["unclamped"] += np.count_nonzero(unclamped)
        totals["wrong"] += np.count_nonzero(float_model.slice_points(output, run.constellation) !=
                                            float_model.slice_points(x, run.constellation))
        totals["residual"] += effective * x.size
        if valid:
            totals["noise_low"] += decibels(noise_rtl / effective)
            totals["noise_awgn"] += decibels(noise_rtl / variance)
            totals["noise_symbols"] += 1

    count = totals["carriers"]
    if count == 0:
        figures.problems.append("no target could be compared")
        return figures
    figures.genie_mer_db = decibels(totals["signal"] / totals["genie"])
    figures.residual_db = decibels(totals["residual"] / count / variance)
    figures.mer_rtl_db = decibels(totals["signal"] / totals["rtl"])
    figures.mer_float_db = decibels(totals["signal"] / totals["float"])
    figures.mer_ideal_db = decibels(totals["signal"] / totals["ideal"])
    figures.mse_rtl_db = decibels(totals["mse_rtl"] / count / variance)
    figures.mse_float_db = decibels(totals["mse_float"] / count / variance)
    figures.reliability_float_lsb = totals["rel_float"] / count
    figures.unclamped_carriers = int(totals["unclamped"])
    if figures.unclamped_carriers:
        figures.reliability_scale_lsb = totals["rel_scale"] / totals["unclamped"]
        figures.reliability_truth_lsb = totals["rel_truth"] / totals["unclamped"]
        figures.reliability_channel_lsb = totals["rel_channel"] / totals["unclamped"]
    if totals["noise_symbols"]:
        figures.noise_low_db = totals["noise_low"] / totals["noise_symbols"]
        figures.noise_awgn_db = totals["noise_awgn"] / totals["noise_symbols"]
    figures.decision_errors = totals["wrong"] / count
    return figures


def judge(run, figures):
    """Failures of the specification's bounds, one line each."""
    failures = list(figures.problems)
    if figures.problems:
        return failures
    mse = figures.mse_rtl_db - figures.mse_float_db
    mer = figures.mer_rtl_db - figures.mer_float_db
    if abs(mse) > BOUND_DB:
        failures.append(f"channel-estimate MSE {mse:+.2f} dB against the float model")
    if abs(mer) > BOUND_DB:
        failures.append(f"output MER {mer:+.2f} dB against the float model")
    if abs(figures.reliability_float_lsb) > BOUND_DB * RELIABILITY_LSB_PER_DB:
        failures.append(f"reliability {figures.reliability_float_lsb:+.2f} LSB against the float "
                        "equalizer")

    if not figures.unclamped_carriers:
        failures.append("no unclamped carrier to judge the reliability's log scale")
    elif abs(figures.reliability_scale_lsb) > BOUND_DB * RELIABILITY_LSB_PER_DB:
        failures.append(f"reliability {figures.reliability_scale_lsb:+.2f} LSB against the log "
                        "scale of the RTL's own estimate over its own noise")

    # The random runs also hold the output to the float model on ideal
    # reception of their channel at their SNR
    if run.name.startswith("rand_") and figures.mer_rtl_db < figures.mer_ideal_db - BOUND_DB:
        failures.append(f"output MER {figures.mer_rtl_db:.2f} dB, more than {BOUND_DB} dB under "
                        f"the float model's {figures.mer_ideal_db:.2f} dB on ideal reception")
    return failures


HEADER = " ".join((
    "test channel mode guard estimation snr_db symbols residual_db genie_mer_db",
    "mse_rtl_db mse_float_db mse_delta_db mer_rtl_db mer_float_db mer_delta_db mer_ideal_db",
    "rel_vs_float_lsb rel_vs_truth_lsb rel_vs_scale_lsb rel_channel_part_lsb unclamped_carriers",
    "noise_vs_residual_db noise_vs_awgn_db decision_errors"))


def summary_line(run, figures):
    return " ".join([
        run.name, run.channel, run.mode, f"1/{run.guard_divisor}", "1d" if run.est_1d else "2d",
        f"{run.snr_db:.2f}", str(len(figures.targets)), f"{figures.residual_db:+.2f}",
        f"{figures.genie_mer_db:.2f}",
        f"{figures.mse_rtl_db:.2f}", f"{figures.mse_float_db:.2f}",
        f"{figures.mse_rtl_db - figures.mse_float_db:+.2f}", f"{figures.mer_rtl_db:.2f}",
        f"{figures.mer_float_db:.2f}", f"{figures.mer_rtl_db - figures.mer_float_db:+.2f}",
        f"{figures.mer_ideal_db:.2f}",
        f"{figures.reliability_float_lsb:+.2f}", f"{figures.reliability_truth_lsb:+.2f}",
        f"{figures.reliability_scale_lsb:+.2f}", f"{figures.reliability_channel_lsb:+.2f}",
        str(figures.unclamped_carriers), f"{figures.noise_low_db:+.2f}",
        f"{figures.noise_awgn_db:+.2f}", f"{figures.decision_errors:.4f}"])


def main(folder):
    folder = Path(folder)
    path = folder / "float_record.txt"
    if not path.exists():
        print(f"FAIL: {path} missing")
        return 1
    run = read_record(path)
    figures = compare(run)
    line = summary_line(run, figures)
    (folder / "float_summary.txt").write_text(HEADER + "\n" + line + "\n")
    print(HEADER)
    print(line)
    print(f"MSE is over the carrier noise {run.snr_db:.2f} dB down, on data carriers, "
          f"tags {figures.targets[0] if figures.targets else '-'} to "
          f"{figures.targets[-1] if figures.targets else '-'}")
    failures = judge(run, figures)
    for failure in failures:
        print(f"FAIL: {run.name}: {failure}")
    if failures:
        return 1
    print(f"float comparison passed: {run.name}")
    return 0


def table(folders):
    """The summaries of finished runs, one line each, for the figures in the documents."""
    print(HEADER)
    for folder in folders:
        summary = Path(folder) / "float_summary.txt"
        if summary.exists():
            print(summary.read_text().splitlines()[1])
        else:
            print(f"{Path(folder).name} no summary")


def other_caps(tap_cap, iteration_cap, folder):
    """Float figures of a finished run with other caps on the same received carriers."""
    run = read_record(Path(folder) / "float_record.txt")
    recorded = (run.tap_cap, run.iteration_cap)
    run.tap_cap, run.iteration_cap = tap_cap, iteration_cap
    run.dd_pass = run.dd_pass and tap_cap > 0
    figures = compare(run)
    for problem in figures.problems:
        print(f"FAIL: {run.name}: {problem}")
    if figures.problems:
        return 1
    print(f"{run.name}: TAP_CAP {tap_cap} and ITER_CAP {iteration_cap} instead of {recorded[0]} "
          f"and {recorded[1]}: float MSE {figures.mse_float_db:.2f} dB, float MER "
          f"{figures.mer_float_db:.2f} dB, ideal reception {figures.mer_ideal_db:.2f} dB, "
          f"against the RTL's {figures.mer_rtl_db:.2f} dB at the recorded caps")
    return 0


def other_fallback(level, dd_level, folder):
    """Float figures of a finished run with other FALLBACK levels on the same received carriers."""
    run = read_record(Path(folder) / "float_record.txt")
    recorded = (run.fallback_level, run.dd_fallback_level)
    run.fallback_level, run.dd_fallback_level = level, dd_level
    figures = compare(run)
    for problem in figures.problems:
        print(f"FAIL: {run.name}: {problem}")
    if figures.problems:
        return 1
    print(f"{run.name}: FALLBACK {level} and {dd_level} instead of {recorded[0]} and "
          f"{recorded[1]}: float MSE {figures.mse_float_db:.2f} dB, float MER "
          f"{figures.mer_float_db:.2f} dB, ideal reception {figures.mer_ideal_db:.2f} dB, "
          f"against the RTL's {figures.mer_rtl_db:.2f} dB at the recorded levels")
    return 0


if __name__ == "__main__":
    if len(sys.argv) > 2 and sys.argv[1] == "--table":
        table(sys.argv[2:])
        sys.exit(0)
    if len(sys.argv) == 5 and sys.argv[1] == "--caps":
        sys.exit(other_caps(int(sys.argv[2]), int(sys.argv[3]), sys.argv[4]))
    if len(sys.argv) == 5 and sys.argv[1] == "--fallback":
        sys.exit(other_fallback(int(sys.argv[2]), int(sys.argv[3]), sys.argv[4]))
    sys.exit(main(sys.argv[1]))
