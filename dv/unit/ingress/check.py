#!/usr/bin/env python3
"""Accuracy of the vb_ingress outputs against floating-point interpolation and the ideal signal."""
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import gen  # noqa: E402

FARROW = np.array(gen.FARROW_COEF, dtype=float) / (1 << gen.gen_farrow.COEF_FRAC_W)
TAP_OFFSETS = np.arange(-gen.HALF_TAPS + 1, gen.HALF_TAPS + 1)
# Per-component rounding: branch filters and Horner steps 0.1, final 0.5, fraction truncation 0.1,
# derotator 0.5
ROUNDING_BOUND = (0.1 + 0.5 + 0.1 + 0.5) * np.sqrt(2)
# Phase truncated to 12 bits with a half-step offset, table amplitude 2^15 - 1
PHASE_BOUND = np.pi / 4096 + 2.0 / 32767

# Resampler design figures up to the band edge, for a flat spectrum and mu uniform over [0, 1):
# the whole error, and the part that changes with mu, in dB relative to the signal (rms)
DESIGN_TOTAL_DB = -32.0
DESIGN_VARYING_DB = -36.7
# Allowance for a finite set of random tones and for the fixed-point noise
BAND_MARGIN_DB = 2.0


def farrow_weights(mu):
    """Weights of taps x(-3) .. x(4) at fraction mu, from the quantized branch filters."""
    t = mu - 0.5
    weights = np.zeros((len(mu), 2 * gen.HALF_TAPS))
    for d in range(FARROW.shape[0]):
        sign = 1 if d % 2 == 0 else -1
        for k in range(gen.HALF_TAPS):
            weights[:, gen.HALF_TAPS + k] += FARROW[d, k] * t**d
            weights[:, gen.HALF_TAPS - 1 - k] += sign * FARROW[d, k] * t**d
    return weights


def kernel_response(freqs, mu):
    """H(f, mu) e^(-j 2 pi f mu), the response relative to an ideal delay, shape (mu, f)."""
    weights = farrow_weights(mu)
    phasors = np.exp(2j * np.pi * freqs[:, None] * TAP_OFFSETS[None, :])
    return (weights @ phasors.T) * np.exp(-2j * np.pi * freqs[None, :] * mu[:, None])


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    _, cases = gen.scenarios(seed)
    rows = np.loadtxt(os.path.join(outdir, "ingress_out.txt"), dtype=int, ndmin=2)
    input_bound = 0.5 * np.abs(farrow_weights(np.linspace(0, 1, 257))).sum(axis=1).max() * np.sqrt(2)
    failures = 0
    print(f"{'scenario':15s} {'outputs':>8s} {'fixed err':>10s} {'bound':>8s} {'ideal err dB':>13s} {'bound dB':>9s}")
    band_rows = []
    for index, (name, kind, band, level, count, cfo, sfo, _) in enumerate(cases):
        signal = gen.make_signal(np.random.default_rng(seed * 100 + index), kind, band, level)
        samples = np.array(gen.quantize(signal(np.arange(count))))
        got = rows[rows[:, 0] == index]
        rtl = got[:, 1] + 1j * got[:, 2]
        if len(rtl) == 0:
            print(f"{name}: no outputs")
            failures += 1
            continue

        # Output k sits at input time -4 + k (2^30 - sfo) / 2^30 and is turned by k cfo
        k = np.arange(len(rtl))
        times = gen.OUTPUT_OFFSET + k * (gen.ONE - sfo) / gen.ONE
        rotation = np.exp(-2j * np.pi * ((k * cfo) % (1 << gen.PHASE_W)) / (1 << gen.PHASE_W))
        valid = (times >= gen.HALF_TAPS - 1) & (times < count - gen.HALF_TAPS - 1)
        base = np.floor(times[valid]).astype(int)
        mu = times[valid] - base
        x = samples[:, 0] + 1j * samples[:, 1]
        window = np.stack([x[base + offset] for offset in TAP_OFFSETS], axis=1)
        float_out = (farrow_weights(mu) * window).sum(axis=1) * rotation[valid]
        fixed_err = np.abs(rtl[valid] - float_out)
        fixed_bound = ROUNDING_BOUND + np.abs(float_out) * PHASE_BOUND
        clipped = np.max(np.abs(samples)) >= 2047 or np.max(np.abs(got[:, 1:])) >= 2047
        fixed_ok = clipped or np.all(fixed_err <= fixed_bound)

        # Against the ideal signal: kernel error of the tones present plus input rounding
        ideal = signal(times[valid]) * rotation[valid]
        err_power = np.mean(np.abs(rtl[valid] - ideal) ** 2)
        sig_power = np.mean(np.abs(ideal) ** 2)
        kernel = np.abs(kernel_response(signal.freqs, mu) - 1)
        predicted = np.mean((kernel**2 * np.abs(signal.amps[None, :]) ** 2).sum(axis=1))
        bound_power = (np.sqrt(predicted) + input_bound + np.mean(fixed_bound)) ** 2
        ideal_ok = clipped or err_power <= bound_power
        err_db = 10 * np.log10(err_power / sig_power)
        bound_db = 10 * np.log10(bound_power / sig_power)
        note = " (clipping: bit-exact check only)" if clipped else ""
        print(
            f"{name:15s} {len(rtl):8d} {np.max(fixed_err):10.3f} {np.max(fixed_bound):8.3f} "
            f"{err_db:13.1f} {bound_db:9.1f}{note}"
        )
        if not (fixed_ok and ideal_ok):
            failures += 1
            print(f"FAIL {name}: fixed ok {fixed_ok}, ideal ok {ideal_ok}")

        # Whole band against the design figures. The part of the error that changes with mu is
        # what is left after the mean response over mu, applied to every tone, is taken off.
        if kind == "band":
            steady = kernel_response(signal.freqs, np.linspace(0, 1, 1024, endpoint=False)).mean(axis=0)
            steady_ideal = scaled_tones(signal, steady)(times[valid]) * rotation[valid]
            varying_db = 10 * np.log10(np.mean(np.abs(rtl[valid] - steady_ideal) ** 2) / sig_power)
            band_rows.append((name, err_db, varying_db))

    print(f"{'band scenario':15s} {'total dB':>9s} {'bound':>6s} {'varying dB':>11s} {'bound':>6s}")
    for name, err_db, varying_db in band_rows:
        total_ok = err_db <= DESIGN_TOTAL_DB + BAND_MARGIN_DB
        varying_ok = varying_db <= DESIGN_VARYING_DB + BAND_MARGIN_DB
        print(
            f"{name:15s} {err_db:9.1f} {DESIGN_TOTAL_DB + BAND_MARGIN_DB:6.1f} "
            f"{varying_db:11.1f} {DESIGN_VARYING_DB + BAND_MARGIN_DB:6.1f}"
        )
        if not (total_ok and varying_ok):
            failures += 1
            print(f"FAIL {name}: error above the design figure plus {BAND_MARGIN_DB} dB")
    if len(band_rows) != 2:
        failures += 1
        print(f"FAIL: expected two whole-band scenarios, found {len(band_rows)}")
    if failures:
        print(f"CHECK FAILED: {failures} scenario(s)")
        sys.exit(1)
    print("CHECK PASSED")


def scaled_tones(signal, gains):
    """The same tones, each scaled by the given complex gain."""
    tone = gen.Tone(signal.freqs, np.ones(len(signal.freqs)), np.zeros(len(signal.freqs)))
    tone.amps = signal.amps * gains
    return tone


if __name__ == "__main__":
    main()
