#!/usr/bin/env python3
"""Cases for tb_tapest: impulse responses from the NumPy transmitter and channel, and register values."""

import sys
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1] / "py"))
import channel_set  # noqa: E402
import dvbt  # noqa: E402
import float_model  # noqa: E402
import tapest_model as tm  # noqa: E402

MODE = {"2k": 0, "8k": 1}
CARRIER_SCALE = 8192
FALL_HALF = 1 << 15
# A half-scale tap value whose LS estimate from its own kernel image returns it exactly
TAIL_TAP = (35001, 10000)
SYMBOLS = 8
# Carrier-scale path whose CIR peak at e = 9 in 8K lies between 109,070 and 131,071
PEAK_PATH = 8800
# Thresholds of the set a search does not take: they would commit a tap at every peak
OTHER_SET = dict(start=1, fall=65535, lse=0)


def quantize_cir(response, layout, peak_bits=16, with_exponent=False):
    """Inverse transform of a carrier-order response as the transform memory holds it.

    The engine computes the sum without 1/N and keeps 18-bit mantissas under a
    block exponent. We take the carrier scale (8,192 for a unit channel) and
    pick the power of two that puts the largest component between 2^(peak_bits - 1)
    and 2^peak_bits, which is where the engine's headroom rule leaves it.
    """
    spectrum = np.zeros(layout.fft_size, dtype=complex)
    spectrum[layout.bins] = response * CARRIER_SCALE
    cir = np.fft.ifft(spectrum) * layout.fft_size
    peak = max(np.max(np.abs(cir.real)), np.max(np.abs(cir.imag)), 1e-30)
    exponent = int(np.floor(np.log2(peak))) - (peak_bits - 1)
    scaled = cir / 2.0 ** exponent
    out = np.empty((layout.fft_size, 2), dtype=np.int64)
    out[:, 0] = np.clip(np.floor(scaled.real + 0.5), -tm.MANTISSA_MAX, tm.MANTISSA_MAX)
    out[:, 1] = np.clip(np.floor(scaled.imag + 0.5), -tm.MANTISSA_MAX, tm.MANTISSA_MAX)
    return (out, exponent) if with_exponent else out


def gain_table(mode):
    """Inverse gain of the inner cubic Lagrange set at the start of each distance bin, Q2.14."""
    size = tm.FFT_SIZE[mode]
    words = []
    for k in range(64):
        distance = k * (1 << tm.GAIN_SHIFT[mode])
        gain = float_model.interpolator_gain(distance, 3, size)
        # A grid search never reaches the words past its span, so they are made distinct to
        # show the clamp at word 63
        words.append(int(min(65535, np.floor(16384 / gain + 0.5))) if gain > 0.25 else 65535 - k)
    return words


def grid_response(drawn, snr_db, rng):
    """Third-carrier grid estimate of one symbol, as the float model builds it from noisy pilots."""
    entry = drawn.case
    transmitter = dvbt.Transmitter(entry.mode, entry.guard_divisor, "64qam",
                                   dvbt.RandomSource(rng))
    symbols = channel_set.receive(drawn, transmitter, SYMBOLS, snr_db, rng, "frequency")
    layout = float_model.Layout(entry.mode)
    phases = [s[2].symbol_in_frame % 4 for s in symbols]
    ls = [float_model.pilot_ls(s[0], layout, p) for s, p in zip(symbols, phases)]
    target = 4
    tau_c = round(drawn.centre_delay())
    grid = float_model.time_interpolate(ls, phases, target, layout)
    estimate = float_model.frequency_interpolate(grid, 3, 0, layout, tau_c)
    own = layout.own_pilots(phases[target])
    estimate[own] = ls[target][own]
    return estimate, layout, tau_c


def full_response(delays, gains, mode, snr_db, rng):
    """Full-density response of given taps with carrier noise, as a decision-directed pass gives it."""
    layout = float_model.Layout(mode)
    phase = -2j * np.pi * np.outer(layout.offsets, np.array(delays, dtype=float)) / layout.fft_size
    response = np.exp(phase) @ np.array(gains, dtype=complex)
    if snr_db is not None:
        noise = rng.standard_normal(layout.count) + 1j * rng.standard_normal(layout.count)
        response = response + noise * np.sqrt(10.0 ** (-snr_db / 10.0) / 2.0)
    return response, layout


def spikes(mode, samples):
    """A synthetic impulse response: zero but for the given (delay, re, im) samples."""
    cir = np.zeros((tm.FFT_SIZE[MODE[mode]], 2), dtype=np.int64)
    for delay, re, im in samples:
        cir[delay] = (re, im)
    return cir


def registers(cir, mode, span_start, span_length, start_fraction=0.05, fall=int(0.9 * 65536),
              lse_fraction=3e-3, exponent=tm.THRESH_SHIFT):
    """Threshold start from the span's peak measure, LSE threshold as a fraction of its energy.

    Both are taken to the carrier scale with the CIR's exponent, as firmware sets them.
    """
    size = tm.FFT_SIZE[mode]
    span = (span_start + np.arange(span_length)) % size
    peak = int(np.max(tm.magnitude(cir[span, 0], cir[span, 1])))
    energy = int(np.sum(cir[span] ** 2))
    start = int(peak * start_fraction * 2.0 ** (exponent - tm.THRESH_SHIFT))
    lse = int(energy * lse_fraction * 2.0 ** (2 * exponent - tm.LSE_SHIFT))
    return dict(thresh_start=min(65535, start), thresh_fall=fall, lse_thresh=min(lse, 2**32 - 1))


def case(name, mode, op, tau_c, cir, **fields):
    """One case. Thresholds are given as thresh_*, and a full-density search gets them in its
    own dd_thresh_* set while the grid set holds OTHER_SET, and the other way round."""
    entry = dict(name=name, reset_before=0, mode=MODE[mode], search_op=op, tau_c=tau_c, tap_cap=32,
                 iter_cap=48, search_win=0, thresh_start=0, thresh_fall=0, lse_thresh=0,
                 exp=tm.THRESH_SHIFT, run_values=1, run_write=1, snap_req=0, alias_from=-1,
                 load_cir=int(cir is not None), cir=cir, fallback_level=0, dd_fallback_level=0,
                 est_mode=0, tau_c_1d=0, win_shift=0, kernel=tm.kernel_table(MODE[mode]),
                 gain=gain_table(MODE[mode]))
    if cir is not None and "thresh_start" not in fields and op != tm.OP_NONE:
        size = tm.FFT_SIZE[MODE[mode]]
        if op == tm.OP_SEARCH_GRID:
            length = tm.GRID_SPAN[MODE[mode]]
        else:
            length = min(fields.get("search_win", 0), size)
        entry.update(registers(cir, MODE[mode], (tau_c - (length >> 1)) % size, length,
                               exponent=fields.get("exp", tm.THRESH_SHIFT)))
    entry.update(fields)
    given = [entry["thresh_start"], entry["thresh_fall"], entry["lse_thresh"]]
    other = [OTHER_SET["start"], OTHER_SET["fall"], OTHER_SET["lse"]]
    own, unused = (("dd_", ""), ("", "dd_"))[op != tm.OP_SEARCH_FULL]
    for key, taken, left in zip(("thresh_start", "thresh_fall", "lse_thresh"), given, other):
        entry[own + key] = taken
        entry[unused + key] = left
    return entry


def build_cases(seed):
    rng = np.random.default_rng(seed)
    cases = []

    # Two echoes one sample apart, and a third at 40
    drawn = channel_set.draw(channel_set.case("adjacent_8k"))
    response, layout, tau_c = grid_response(drawn, 30.0, rng)
    cir, exp = quantize_cir(response, layout, with_exponent=True)
    cases.append(case("adjacent_8k", "8k", tm.OP_SEARCH_GRID, tau_c, cir, exp=exp, snap_req=1,
                      reset_before=1))

    # Pre-echo 48 samples early, searched at the end of the buffer
    drawn = channel_set.draw(channel_set.case("wrapped_pre_echo_8k"))
    response, layout, tau_c = grid_response(drawn, 30.0, rng)
    cir, exp = quantize_cir(response, layout, with_exponent=True)
    cases.append(case("wrapped_pre_echo_8k", "8k", tm.OP_SEARCH_GRID, tau_c, cir, exp=exp,
                      alias_from=(50 - (tau_c - tm.GRID_SPAN[1] // 2)) % 8192))

    # Echo at 1,946 samples in a 1/4 guard, 973 samples from the centre, with gain correction
    drawn = channel_set.draw(channel_set.case("guard_end_8k"))
    response, layout, tau_c = grid_response(drawn, 30.0, rng)
    cir, exp = quantize_cir(response, layout, with_exponent=True)
    cases.append(case("guard_end_8k", "8k", tm.OP_SEARCH_GRID, tau_c, cir, exp=exp))

    # The sparse vector just written, searched again at full density
    cases.append(case("rewritten_vector_8k", "8k", tm.OP_SEARCH_FULL, tau_c, None, search_win=8192,
                      thresh_start=20000, thresh_fall=FALL_HALF, lse_thresh=0, iter_cap=6))

    # 32 taps over a 1/4 guard at full density, stopped by the tap cap
    drawn = channel_set.draw(channel_set.case("dense32_8k"))
    delays = list(drawn.effective_delays())
    response, layout = full_response(delays, drawn.channel.gains, "8k", 35.0, rng)
    cir, exp = quantize_cir(response, layout, with_exponent=True)
    cases.append(case("dense32_8k", "8k", tm.OP_SEARCH_FULL, 900, cir, search_win=2400, exp=exp,
                      **registers(cir, 1, 900 - 1200, 2400, 0.3, int(0.97 * 65536), 0.0, exp)))

    # Close echoes of mixed phase at 100 and 102 with a strong path just past the window.
    # Its sidelobe peaks inside the window, and the kernel cut at 16 samples
    # makes that pick raise the energy, so it is rejected and the weaker taps
    # at 200 and 300 must still be found after it.
    response, layout = full_response([100, 102, 200, 300, 378], [0.5, -0.4j, 0.2, 0.15j, 1.0],
                                     "2k", None, rng)
    cir, exp = quantize_cir(response, layout, with_exponent=True)
    cases.append(case("mixed_phase_2k", "2k", tm.OP_SEARCH_FULL, 160, cir, exp=exp, search_win=400,
                      reset_before=1, snap_req=1))

    # Pre-echoes in 2K through the grid estimate
    drawn = channel_set.draw(channel_set.case("pre_echo_2k"))
    response, layout, tau_c = grid_response(drawn, 25.0, rng)
    cir, exp = quantize_cir(response, layout, with_exponent=True)
    cases.append(case("pre_echo_2k", "2k", tm.OP_SEARCH_GRID, tau_c, cir, exp=exp, snap_req=1,
                      alias_from=tm.GRID_SPAN[0] // 2))

    # Deep fade: nothing reaches the threshold, the list of the case before is kept and written
    response, layout = full_response([40], [1.0], "2k", 20.0, rng)
    faded = quantize_cir(response * 10.0 ** (-50.0 / 20.0), layout, peak_bits=16)
    faded = np.floor_divide(faded, 1 << 12)
    cases.append(case("deep_fade_2k", "2k", tm.OP_SEARCH_GRID, 40, faded, thresh_start=60000,
                      thresh_fall=FALL_HALF, lse_thresh=0, snap_req=1))

    # Values only, on the vector the deep fade wrote, centred far away: the grid list of
    # pre_echo_2k is corrected again with the last gain word
    cases.append(case("values_far_centre_2k", "2k", tm.OP_NONE, -1000, None, run_write=1))

    # A span under the grid span right after a grid search that committed nothing: no scan,
    # and the list stays
    cases.append(case("narrow_after_fade_2k", "2k", tm.OP_SEARCH_FULL, 60,
                      spikes("2k", [(30, 40000, 0), (90, 20000, 0)]), search_win=300))

    # Kernel centre under 2^15: every LS value is zero and every pick is rejected
    response, layout = full_response([30, 90], [1.0, 0.5], "2k", 30.0, rng)
    cir = quantize_cir(response, layout)
    small = case("small_kernel_2k", "2k", tm.OP_SEARCH_FULL, 60, cir, search_win=300, iter_cap=3)
    small["kernel"] = [w // 2 for w in small["kernel"]]
    cases.append(small)

    # Kernel centre of exactly 2^15, the smallest that still gives a reciprocal
    edge = case("kernel_centre_edge_2k", "2k", tm.OP_SEARCH_FULL, 60, cir, search_win=300, iter_cap=3)
    edge["kernel"] = [w // 2 for w in edge["kernel"]]
    edge["kernel"][tm.KERNEL_HALF] = 1 << 15
    cases.append(edge)

    # Full-scale samples, whose half-scale LS values stay clear of saturation
    response, layout = full_response([10, 11, 300], [1.0, -1.0j, 0.7], "2k", None, rng)
    loud = quantize_cir(response, layout, peak_bits=18)
    cases.append(case("full_scale_2k", "2k", tm.OP_SEARCH_FULL, 150, loud, search_win=600))

    # With a kernel centre of exactly 2^15 the LS value equals the sample, so -131,072
    # saturates it, and the tap's share drives its opposite neighbour into saturation
    clipped = case("saturation_2k", "2k", tm.OP_SEARCH_FULL, 200,
                   spikes("2k", [(100, -131072, 0), (101, 120000, 0), (300, 20000, 0)]),
                   search_win=400, thresh_start=10000, thresh_fall=65535, lse_thresh=0,
                   iter_cap=2)
    clipped["kernel"][tm.KERNEL_HALF] = 1 << 15
    cases.append(clipped)

    # Stops by the iteration cap and by the LSE threshold
    drawn = channel_set.draw(channel_set.case("pre_echo_2k"))
    response, layout, tau_c = grid_response(drawn, 30.0, rng)
    cir, exp = quantize_cir(response, layout, with_exponent=True)
    cases.append(case("iteration_cap_2k", "2k", tm.OP_SEARCH_GRID, tau_c, cir, exp=exp, iter_cap=3))
    cases.append(case("lse_stop_2k", "2k", tm.OP_SEARCH_GRID, tau_c, cir, exp=exp,
                      **registers(cir, 0, (tau_c - 341) % 2048, 683, 0.05, int(0.9 * 65536), 0.05,
                                  exp)))

    # No scan at zero caps and window, then a reset that empties the list
    cases.append(case("tap_cap_zero_2k", "2k", tm.OP_SEARCH_GRID, tau_c, cir, tap_cap=0))
    cases.append(case("iter_cap_zero_2k", "2k", tm.OP_SEARCH_FULL, tau_c, cir, iter_cap=0,
                      search_win=600))
    cases.append(case("window_zero_2k", "2k", tm.OP_SEARCH_FULL, tau_c, cir, search_win=0,
                      thresh_start=100, thresh_fall=FALL_HALF, lse_thresh=0))
    cases.append(case("reset_empty_2k", "2k", tm.OP_NONE, 0, cir, reset_before=1, snap_req=1))

    # A negative centre: the span lies mostly at the end of the buffer
    response, layout = full_response([-300, -180, -20, 60], [0.6j, 1.0, -0.5, 0.3], "2k", 30.0, rng)
    cir, exp = quantize_cir(response, layout, with_exponent=True)
    cases.append(case("negative_centre_2k", "2k", tm.OP_SEARCH_FULL, -120, cir, exp=exp,
                      search_win=512))

    # Synthetic responses for the exact comparisons of the search. Two equal
    # neighbours: the first difference is zero after the first, which still
    # makes it a peak.
    cases.append(case("plateau_2k", "2k", tm.OP_SEARCH_FULL, 200,
                      spikes("2k", [(100, 20000, 0), (101, 20000, 0), (250, 0, -9000)]),
                      search_win=400, thresh_start=5000, thresh_fall=60000, lse_thresh=0,
                      iter_cap=4))

    # After one iteration the threshold is 50,000 x 40,000 / 2^16 = 30,517.58, truncated,
    # exactly the second spike's measure
    cases.append(case("threshold_truncation_2k", "2k", tm.OP_SEARCH_FULL, 200,
                      spikes("2k", [(100, 60000, 0), (300, 30517, 0)]), search_win=400,
                      thresh_start=50000, thresh_fall=40000, lse_thresh=0))

    # The LSE after the first iteration is exactly 25,032 x 2^16, which must not stop
    cases.append(case("lse_equal_2k", "2k", tm.OP_SEARCH_FULL, 200,
                      spikes("2k", [(100, 60067, 0), (300, 30655, 2230)]), search_win=400,
                      thresh_start=50000, thresh_fall=40000, lse_thresh=25032))

    # A tap three samples inside the window start, so its kernel reaches 13 samples outside
    cases.append(case("span_edge_2k", "2k", tm.OP_SEARCH_FULL, 200,
                      spikes("2k", [(103, -40000, 25000), (250, 12000, 0)]), search_win=200,
                      thresh_start=5000, thresh_fall=60000, lse_thresh=0, iter_cap=2))

    # Tail bound: a tap at 100 whose response is exactly its own kernel image, so it leaves
    # no residual, and one spike at distance D. The tap's measure is 40,001, so the bound
    # is 2,500 at D = 17 and 1,250 at D = 32, and nothing at D = 16.
    image = [(100 + j, tm.round_shift(TAIL_TAP[0] * w, 15), tm.round_shift(TAIL_TAP[1] * w, 15))
             for j, w in zip(range(-tm.KERNEL_HALF, tm.KERNEL_HALF + 1), tm.kernel_table(0))]
    for name, delay, level in (("tail_bound_equal_2k", 117, 2500), ("tail_bound_above_2k", 117, 2501),
                               ("tail_bound_octave_2k", 132, 1251), ("tail_bound_none_2k", 116, 1)):
        samples = [entry for entry in image if entry[0] != delay] + [(delay, level, 0)]
        cases.append(case(name, "2k", tm.OP_SEARCH_FULL, 200, spikes("2k", samples), search_win=400,
                          thresh_start=1, thresh_fall=65535, lse_thresh=0, iter_cap=2))

    # One channel with a -22 dB echo on both sides of an exponent step: the same response
    # read with one more bit of headroom. The thresholds are on the carrier scale and stay
    # put, so the echo is found in both, where a threshold on the mantissa would lose it
    # in the second.
    response, layout = full_response([0, 300], [1.0, 10.0 ** (-22.0 / 20.0)], "8k", 40.0, rng)
    before, exp_before = quantize_cir(response, layout, with_exponent=True)
    after, exp_after = quantize_cir(response, layout, peak_bits=15, with_exponent=True)
    echo = int(tm.magnitude(before[300, 0], before[300, 1]))
    if not int(tm.magnitude(after[300, 0], after[300, 1])) < int(0.8 * echo):
        sys.exit("gen.py: the exponent step case does not cross a mantissa threshold")
    step = dict(thresh_start=int(0.8 * echo * 2.0 ** (exp_before - tm.THRESH_SHIFT)),
                thresh_fall=int(0.9 * 65536), lse_thresh=0, snap_req=1)
    cases.append(case("exponent_step_before_8k", "8k", tm.OP_SEARCH_GRID, 100, before,
                      exp=exp_before, **step))
    cases.append(case("exponent_step_after_8k", "8k", tm.OP_SEARCH_GRID, 100, after, exp=exp_after,
                      **step))

    # Exponents at both ends of the 6-bit range: at -32 every LSE threshold above zero stops
    # after one iteration, at 31 the largest START admits every peak
    extremes = spikes("2k", [(100, 20000, 0), (180, 9000, 0), (250, 0, -4000)])
    cases.append(case("exponent_min_2k", "2k", tm.OP_SEARCH_FULL, 200, extremes, exp=-32,
                      search_win=400, thresh_start=0, thresh_fall=65535, lse_thresh=1))
    cases.append(case("exponent_max_2k", "2k", tm.OP_SEARCH_FULL, 200, extremes, exp=31,
                      search_win=400, thresh_start=65535, thresh_fall=65535,
                      lse_thresh=2**32 - 1, iter_cap=3))

    # A single path of 8,800 on the carrier scale peaks at 8,800 * 6,817 / 2^9 = 117,167 with
    # e = 9, above the 109,070 from which a full-scale tap value would saturate
    response, layout = full_response([40], [PEAK_PATH / CARRIER_SCALE], "8k", None, rng)
    cir, exp = quantize_cir(response, layout, peak_bits=17, with_exponent=True)
    if exp != 9 or int(np.max(np.abs(cir))) != 117167:
        sys.exit("gen.py: the full-scale peak case does not peak at 117,167 with e = 9")
    cases.append(case("full_scale_peak_8k", "8k", tm.OP_SEARCH_GRID, 40, cir, exp=exp,
                      snap_req=1))

    # A full-density search on the grid estimate keeps the grid taps outside its
    # span. The grid list is 200, 60, 300, and the search of 150 to 249 commits
    # 200 again and then stops with the two kept taps and its own at the cap.
    spaced = dict(thresh_start=5000, thresh_fall=60000, lse_thresh=0, iter_cap=4)
    cases.append(case("keep_grid_2k", "2k", tm.OP_SEARCH_GRID, 200,
                      spikes("2k", [(200, 40000, 0), (60, 0, 30000), (300, -20000, 0)]), **spaced))
    cases.append(case("keep_full_2k", "2k", tm.OP_SEARCH_FULL, 200,
                      spikes("2k", [(60, 0, 28000), (200, 36000, 2000), (230, 15000, 0),
                                    (300, -21000, 1000)]),
                      search_win=100, tap_cap=3, snap_req=1, **spaced))

    # The list of keep_full_2k written for a symbol whose window lies 70 samples later,
    # as for an output symbol without a whole grid. The tap at 60 wraps to 2,038.
    cases.append(case("held_later_window_2k", "2k", tm.OP_NONE, 200, None, run_values=0,
                      snap_req=1, win_shift=-70))

    # Two kept taps fill a cap of 2, so the search does not scan and the grid list stays
    cases.append(case("keep_cap_grid_2k", "2k", tm.OP_SEARCH_GRID, 200,
                      spikes("2k", [(60, 30000, 0), (300, 0, -20000)]), tap_cap=2, **spaced))
    cases.append(case("keep_cap_full_2k", "2k", tm.OP_SEARCH_FULL, 200,
                      spikes("2k", [(60, 28000, 0), (200, 36000, 0), (300, 0, -21000)]),
                      search_win=100, tap_cap=2, run_values=0, snap_req=1, **spaced))

    # Fallback at level 1, which every search with a tap fails. In one-dimensional mode a
    # tap N/64 or more from the unclamped centre holds it back: 31 samples from 40 is within
    # reach, 32 is not, on either side, across delay 0 and around a negative centre, and 127
    # and 128 in 8K. The two-dimensional search falls back wherever its tap lies.
    single = dict(tap_cap=1, iter_cap=4, thresh_start=20000, thresh_fall=65535, lse_thresh=0,
                  fallback_level=1, run_values=0, run_write=0)
    for name, mode, est_mode, centre, delay in (
            ("reach_inside_1d_2k", "2k", 1, 40, 71), ("reach_outside_1d_2k", "2k", 1, 40, 72),
            ("reach_pre_inside_1d_2k", "2k", 1, 10, 2027),
            ("reach_pre_outside_1d_2k", "2k", 1, 10, 2026),
            ("reach_outside_2d_2k", "2k", 0, 40, 72),
            ("reach_negative_centre_1d_2k", "2k", 1, -20, 12),
            ("reach_inside_1d_8k", "8k", 1, 100, 227), ("reach_outside_1d_8k", "8k", 1, 100, 228)):
        fields = dict(single, snap_req=1, run_write=1) if delay in (71, 72) else single
        cases.append(case(name, mode, tm.OP_SEARCH_GRID, 200 if mode == "2k" else 1000,
                          spikes(mode, [(delay, 40000, 0)]), est_mode=est_mode, tau_c_1d=centre,
                          **fields))

    # A path at 16 and an echo 180 samples later, both 90 samples from the centre at 106,
    # against a cluster 25 samples either side of it, within reach
    pair = dict(tap_cap=2, iter_cap=4, thresh_start=20000, thresh_fall=65535, lse_thresh=0,
                fallback_level=1, run_values=0, run_write=0, tau_c_1d=106)
    far_echo = spikes("2k", [(16, 40000, 0), (196, 0, 26000)])
    cases.append(case("reach_echo_1d_2k", "2k", tm.OP_SEARCH_GRID, 188, far_echo, est_mode=1,
                      **pair))
    cases.append(case("reach_echo_2d_2k", "2k", tm.OP_SEARCH_GRID, 188, far_echo, **pair))
    cases.append(case("reach_cluster_1d_2k", "2k", tm.OP_SEARCH_GRID, 188,
                      spikes("2k", [(81, 40000, 0), (131, 0, 26000)]), est_mode=1, **pair))

    # Paths at 0 and 162 lie 81 samples either side of the centre at 81, inside N/24 but out
    # of reach, where the own-pilot interpolation would leave the symbol unusable
    cases.append(case("reach_wide_pair_1d_2k", "2k", tm.OP_SEARCH_GRID, 188,
                      spikes("2k", [(0, 40000, 0), (162, 0, 26000)]), est_mode=1,
                      **dict(pair, tau_c_1d=81)))

    # A kept grid tap counts as well. The grid list is 160 and 120, and the full-density
    # search of 150 to 249 keeps 120 and commits 160. Around 170, 120 is out of reach and the
    # search keeps its taps. Around 140 both are within reach and it falls back.
    kept = dict(tap_cap=3, iter_cap=4, thresh_start=20000, thresh_fall=65535, lse_thresh=0,
                est_mode=1, run_values=0, run_write=0)
    grid_pair = spikes("2k", [(120, 0, 30000), (160, 36000, 0)])
    full_pair = spikes("2k", [(120, 0, 28000), (160, 35000, 1000)])
    for suffix, centre in (("outside", 170), ("inside", 140)):
        cases.append(case(f"reach_keep_grid_{suffix}_1d_2k", "2k", tm.OP_SEARCH_GRID, 200,
                          grid_pair, tau_c_1d=centre, **kept))
        cases.append(case(f"reach_keep_full_{suffix}_1d_2k", "2k", tm.OP_SEARCH_FULL, 200,
                          full_pair, search_win=100, tau_c_1d=centre, dd_fallback_level=1,
                          **kept))

    # A one-dimensional grid search that falls back leaves no estimate, so a narrow
    # full-density search after it does not scan
    cases.append(case("reach_fallback_grid_1d_2k", "2k", tm.OP_SEARCH_GRID, 200, grid_pair,
                      tau_c_1d=140, fallback_level=1, **kept))
    cases.append(case("reach_narrow_after_fallback_1d_2k", "2k", tm.OP_SEARCH_FULL, 200,
                      full_pair, search_win=100, tau_c_1d=140, dd_fallback_level=1, **kept))

    # Caps and window above their limits act as the limit
    response, layout = full_response(list(range(0, 400, 11)), [0.5] * 37, "2k", 40.0, rng)
    cir, exp = quantize_cir(response, layout, with_exponent=True)
    cases.append(case("caps_over_2k", "2k", tm.OP_SEARCH_FULL, 200, cir, exp=exp, tap_cap=63,
                      iter_cap=63, search_win=16383,
                      **registers(cir, 0, 0, 2048, 0.3, int(0.98 * 65536), 0.0, exp)))
    return cases


def committed(report):
    return {entry.delay for entry in report.log if entry.commit}


def rejected(report):
    return {entry.delay for entry in report.log if not entry.commit}


def bound_pick(report, delay, bound, commit):
    """The second pick is the spike, with the given tail bound and outcome, and the first is the tap."""
    return (len(report.log) >= 2 and report.log[0].delay == 100 and report.log[0].commit == 1
            and report.log[1].delay == delay and report.log[1].bound == bound
            and report.log[1].commit == commit and report.log[1].change < 0)


# What each case must reach in the model, so that no case passes without exercising its corner
def half_scale_tap(report, model, delay, value):
    """The tap at delay is committed first and holds the path's half-scale value within 0.1%,
    unsaturated, in the search and after the values job."""
    if not report.log or report.log[0].delay != delay or not report.log[0].commit:
        return False
    listed = dict(model.taps).get(delay)
    for found in (report.log[0].value, listed):
        if found is None or max(abs(found[0]), abs(found[1])) >= tm.MANTISSA_MAX:
            return False
        if abs(abs(complex(*found)) - value) > 1e-3 * value:
            return False
    print(f"full-scale peak: tap {report.log[0].value} after the search, {listed} after the "
          f"values job, path {value}")
    return True


PURPOSES = {
    "wrapped_pre_echo_8k": lambda r, m: {8192 - 48, 0, 100} <= committed(r),
    "guard_end_8k": lambda r, m: {0, 1946} <= committed(r),
    "rewritten_vector_8k": lambda r, m: len(rejected(r)) > 0,
    "dense32_8k": lambda r, m: r.stop == tm.STOP_TAP_CAP and r.taps == 32,
    "mixed_phase_2k": lambda r, m: len(rejected(r)) > 0 and {100, 102, 200, 300} <= committed(r),
    "deep_fade_2k": lambda r, m: r.taps == 0 and r.iterations == 0 and len(m.taps) > 0,
    "narrow_after_fade_2k": lambda r, m: r.taps == 0 and r.iterations == 0 and
        r.stop == tm.STOP_NO_CANDIDATE and len(m.taps) > 0,
    "full_scale_2k": lambda r, m: r.taps > 0 and all(
        max(abs(e.value[0]), abs(e.value[1])) < tm.MANTISSA_MAX for e in r.log),
    "saturation_2k": lambda r, m: r.log and r.log[0].delay == 100 and r.log[0].commit and
        r.log[0].value[0] == -tm.MANTISSA_MAX and
        any(int(m.sets[i][101, 0]) == tm.MANTISSA_MAX for i in (0, 1)),
    "iteration_cap_2k": lambda r, m: r.stop == tm.STOP_ITER_CAP,
    "lse_stop_2k": lambda r, m: r.stop == tm.STOP_LSE,
    "tap_cap_zero_2k": lambda r, m: r.stop == tm.STOP_TAP_CAP and r.iterations == 0,
    "iter_cap_zero_2k": lambda r, m: r.stop == tm.STOP_ITER_CAP and r.iterations == 0,
    "window_zero_2k": lambda r, m: r.stop == tm.STOP_NO_CANDIDATE and r.iterations == 0,
    "caps_over_2k": lambda r, m: r.stop == tm.STOP_TAP_CAP and r.taps == 32,
    "plateau_2k": lambda r, m: r.log and r.log[0].delay == 100,
    "threshold_truncation_2k": lambda r, m: committed(r) == {100, 300},
    "lse_equal_2k": lambda r, m: r.iterations >= 2 and r.log[0].lse == 25032 << 16,
    "span_edge_2k": lambda r, m: 103 in committed(r),
    "kernel_centre_edge_2k": lambda r, m: r.taps > 0,
    "adjacent_8k": lambda r, m: {0, 1, 40} <= committed(r) and any(
        e.change < 0 and not e.commit for e in r.log),
    "tail_bound_equal_2k": lambda r, m: bound_pick(r, 117, 2500, 0),
    "tail_bound_above_2k": lambda r, m: bound_pick(r, 117, 2500, 1),
    "tail_bound_octave_2k": lambda r, m: bound_pick(r, 132, 1250, 1),
    "tail_bound_none_2k": lambda r, m: bound_pick(r, 116, 0, 1),
    "small_kernel_2k": lambda r, m: r.taps == 0 and len(rejected(r)) == 3 and r.stop == tm.STOP_ITER_CAP,
    "negative_centre_2k": lambda r, m: {2048 - 300, 2048 - 180, 2048 - 20, 60} <= committed(r),
    "exponent_step_before_8k": lambda r, m: {0, 300} <= committed(r),
    "exponent_step_after_8k": lambda r, m: {0, 300} <= committed(r),
    "exponent_min_2k": lambda r, m: r.stop == tm.STOP_LSE and r.iterations == 1,
    "exponent_max_2k": lambda r, m: r.stop == tm.STOP_ITER_CAP and committed(r) == {100, 180, 250},
    "full_scale_peak_8k": lambda r, m: half_scale_tap(r, m, 40, PEAK_PATH * 2 ** (13 - 9 - 1)),
    "keep_grid_2k": lambda r, m: [d for d, _ in m.taps] == [200, 60, 300],
    "keep_full_2k": lambda r, m: r.taps == 1 and r.stop == tm.STOP_TAP_CAP and
        [d for d, _ in m.taps] == [60, 300, 200] and all(v != (0, 0) for _, v in m.taps),
    "keep_cap_grid_2k": lambda r, m: [d for d, _ in m.taps] == [60, 300],
    "keep_cap_full_2k": lambda r, m: r.stop == tm.STOP_TAP_CAP and r.iterations == 0 and
        [d for d, _ in m.taps] == [60, 300],
}


def fails_level(report, mode):
    """The search meets the four conditions of a fallback at level 1 with e = 8."""
    return (report.taps > 0 and report.stop != tm.STOP_LSE and
            report.lse >= tm.fallback_limit(1, tm.THRESH_SHIFT, mode))


def fell_back(report, mode, delays):
    return fails_level(report, mode) and report.fallback == 1 and committed(report) == set(delays)


def held_back(report, mode, delays):
    return fails_level(report, mode) and report.fallback == 0 and committed(report) == set(delays)


PURPOSES.update({
    "reach_inside_1d_2k": lambda r, m: fell_back(r, 0, [71]),
    "reach_outside_1d_2k": lambda r, m: held_back(r, 0, [72]),
    "reach_pre_inside_1d_2k": lambda r, m: fell_back(r, 0, [2027]),
    "reach_pre_outside_1d_2k": lambda r, m: held_back(r, 0, [2026]),
    "reach_outside_2d_2k": lambda r, m: fell_back(r, 0, [72]),
    "reach_negative_centre_1d_2k": lambda r, m: held_back(r, 0, [12]),
    "reach_inside_1d_8k": lambda r, m: fell_back(r, 1, [227]),
    "reach_outside_1d_8k": lambda r, m: held_back(r, 1, [228]),
    "reach_echo_1d_2k": lambda r, m: held_back(r, 0, [16, 196]),
    "reach_echo_2d_2k": lambda r, m: fell_back(r, 0, [16, 196]),
    "reach_cluster_1d_2k": lambda r, m: fell_back(r, 0, [81, 131]),
    "reach_wide_pair_1d_2k": lambda r, m: held_back(r, 0, [0, 162]),
    "reach_keep_grid_outside_1d_2k": lambda r, m: r.fallback == 0 and
        [d for d, _ in m.taps] == [160, 120],
    "reach_keep_full_outside_1d_2k": lambda r, m: held_back(r, 0, [160]) and
        [d for d, _ in m.taps] == [120, 160],
    "reach_keep_grid_inside_1d_2k": lambda r, m: r.fallback == 0 and
        [d for d, _ in m.taps] == [160, 120],
    "reach_keep_full_inside_1d_2k": lambda r, m: fell_back(r, 0, [160]) and
        [d for d, _ in m.taps] == [120, 160],
    "reach_fallback_grid_1d_2k": lambda r, m: fell_back(r, 0, [160, 120]),
    "reach_narrow_after_fallback_1d_2k": lambda r, m: r.taps == 0 and r.iterations == 0 and
        [d for d, _ in m.taps] == [160, 120],
})


def write_cases(path, cases):
    with open(path, "w") as handle:
        handle.write(f"{len(cases)}\n")
        for entry in cases:
            head = [entry["name"]] + [str(entry[f]) for f in tm.CASE_FIELDS]
            handle.write(" ".join(head) + "\n")
            if entry["load_cir"]:
                for re, im in entry["cir"]:
                    handle.write(f"{re} {im}\n")
            handle.write(" ".join(str(w) for w in entry["kernel"]) + "\n")
            handle.write(" ".join(str(w) for w in entry["gain"]) + "\n")


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: gen.py OUTDIR SEED")
    outdir, seed = Path(sys.argv[1]), int(sys.argv[2])
    outdir.mkdir(parents=True, exist_ok=True)
    cases = build_cases(seed)
    write_cases(outdir / "cases.txt", cases)
    model = tm.TapEstimator()
    missed, expected = [], []
    for index, entry in enumerate(tm.read_cases(outdir / "cases.txt")):
        lines, reports = tm.expected_lines([entry], model, index)
        expected += lines
        report = reports[0]
        if report is not None:
            print(f"{entry['name']}: {report.taps} taps, {report.iterations} iterations, "
                  f"stop {report.stop}, rejected {len(rejected(report))}")
        purpose = PURPOSES.get(entry["name"])
        if purpose is not None and not purpose(report, model):
            missed.append(entry["name"])
    (outdir / "expected.txt").write_text("\n".join(expected) + "\n")
    if missed:
        sys.exit(f"gen.py: cases that miss their purpose: {' '.join(missed)}")


if __name__ == "__main__":
    main()
