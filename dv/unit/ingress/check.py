#!/usr/bin/env python3
"""Accuracy of the vb_ingress outputs against floating-point interpolation and the ideal signal."""
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import gen  # noqa: E402

SKIP = 4
# Per-component rounding: Horner steps 0.25, final 0.5, fraction truncation 0.1, derotator 0.5
ROUNDING_BOUND = (0.25 + 0.5 + 0.1 + 0.5) * np.sqrt(2)
# Phase truncated to 12 bits with a half-step offset, table amplitude 2^15 - 1
PHASE_BOUND = np.pi / 4096 + 2.0 / 32767
# Input rounding through the kernel (sum of absolute weights at most 1.25)
INPUT_BOUND = 0.5 * 1.25 * np.sqrt(2)


def lagrange_weights(mu):
    return np.stack(
        [
            -mu * (mu - 1) * (mu - 2) / 6,
            (mu + 1) * (mu - 1) * (mu - 2) / 2,
            -(mu + 1) * mu * (mu - 2) / 2,
            (mu + 1) * mu * (mu - 1) / 6,
        ],
        axis=1,
    )


def kernel_error(freqs, mu):
    """|H(f, mu) - exp(j 2 pi f mu)| for the four-point Lagrange kernel on taps -1..2."""
    taps = np.array([-1, 0, 1, 2])
    weights = lagrange_weights(mu)
    response = (weights[:, None, :] * np.exp(-2j * np.pi * freqs[None, :, None] * taps[None, None, :])).sum(axis=2)
    return np.abs(response - np.exp(-2j * np.pi * freqs[None, :] * mu[:, None]))


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    _, cases = gen.scenarios(seed)
    rows = np.loadtxt(os.path.join(outdir, "ingress_out.txt"), dtype=int, ndmin=2)
    failures = 0
    print(f"{'scenario':14s} {'outputs':>8s} {'fixed err':>10s} {'bound':>8s} {'ideal err dB':>13s} {'bound dB':>9s}")
    for index, (name, kind, band, level, count, cfo, sfo, _) in enumerate(cases):
        signal = gen.make_signal(np.random.default_rng(seed * 100 + index), kind, band, level)
        samples = np.array(gen.quantize(signal(np.arange(count))))
        got = rows[rows[:, 0] == index]
        rtl = got[:, 1] + 1j * got[:, 2]
        if len(rtl) == 0:
            print(f"{name}: no outputs")
            failures += 1
            continue

        # Output k sits at input time -2 + k (2^30 - sfo) / 2^30 and is turned by k cfo
        k = np.arange(len(rtl))
        times = -2.0 + k * (gen.ONE - sfo) / gen.ONE
        rotation = np.exp(-2j * np.pi * ((k * cfo) % (1 << gen.PHASE_W)) / (1 << gen.PHASE_W))
        valid = (k >= SKIP) & (times < count - 3)
        base = np.floor(times[valid]).astype(int)
        mu = times[valid] - base
        x = samples[:, 0] + 1j * samples[:, 1]
        window = np.stack([x[base + offset] for offset in (-1, 0, 1, 2)], axis=1)
        float_out = (lagrange_weights(mu) * window).sum(axis=1) * rotation[valid]
        fixed_err = np.abs(rtl[valid] - float_out)
        fixed_bound = ROUNDING_BOUND + np.abs(float_out) * PHASE_BOUND
        clipped = np.max(np.abs(samples)) >= 2047 or np.max(np.abs(got[:, 1:])) >= 2047
        fixed_ok = clipped or np.all(fixed_err <= fixed_bound)

        # Against the ideal signal: kernel error of the tones present plus input rounding
        ideal = signal(times[valid]) * rotation[valid]
        err_power = np.mean(np.abs(rtl[valid] - ideal) ** 2)
        sig_power = np.mean(np.abs(ideal) ** 2)
        kernel = kernel_error(signal.freqs, mu)
        predicted = np.mean((kernel**2 * np.abs(signal.amps[None, :]) ** 2).sum(axis=1))
        bound_power = (np.sqrt(predicted) + INPUT_BOUND + np.mean(fixed_bound)) ** 2
        ideal_ok = clipped or err_power <= bound_power
        err_db = 10 * np.log10(err_power / sig_power)
        bound_db = 10 * np.log10(bound_power / sig_power)
        note = " (clipping: bit-exact check only)" if clipped else ""
        print(
            f"{name:14s} {len(rtl):8d} {np.max(fixed_err):10.3f} {np.max(fixed_bound):8.3f} "
            f"{err_db:13.1f} {bound_db:9.1f}{note}"
        )
        if not (fixed_ok and ideal_ok):
            failures += 1
            print(f"FAIL {name}: fixed ok {fixed_ok}, ideal ok {ideal_ok}")
    if failures:
        print(f"CHECK FAILED: {failures} scenario(s)")
        sys.exit(1)
    print("CHECK PASSED")


if __name__ == "__main__":
    main()
