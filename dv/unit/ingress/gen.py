#!/usr/bin/env python3
"""Stimulus and bit-exact expected output for the vb_ingress testbench: gen.py OUTDIR SEED."""
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "..", "scripts"))
import gen_farrow  # noqa: E402
import gen_sincos  # noqa: E402

ONE = 1 << 30
SAMPLE_MAX = 2047
PHASE_W = 24
SIN_TABLE = gen_sincos.sin_table()
FARROW_COEF = gen_farrow.coefficients().tolist()
HALF_TAPS = gen_farrow.HALF_TAPS
V_SHIFT = gen_farrow.COEF_FRAC_W - 4
# Output k lies at input time OUTPUT_OFFSET + k step / 2^30, the first input at time 0
OUTPUT_OFFSET = -4


def saturate(value):
    return max(-SAMPLE_MAX, min(SAMPLE_MAX, value))


def branch_filters(history):
    """v3..v0 at 2^-4 of a sample from history = [x(-3) .. x(4)], returned as [v0, v1, v2, v3]."""
    pair_sum = [history[HALF_TAPS + k] + history[HALF_TAPS - 1 - k] for k in range(HALF_TAPS)]
    pair_diff = [history[HALF_TAPS + k] - history[HALF_TAPS - 1 - k] for k in range(HALF_TAPS)]
    result = []
    for d, row in enumerate(FARROW_COEF):
        pairs = pair_sum if d % 2 == 0 else pair_diff
        total = sum(c * p for c, p in zip(row, pairs))
        value = (total + (1 << (V_SHIFT - 1))) >> V_SHIFT
        assert abs(value) < 1 << 17
        result.append(value)
    return result


def farrow_point(branches, mu):
    """Horner evaluation at t = mu - 2^15 (mu a 16-bit fraction)."""
    v0, v1, v2, v3 = branches
    t = mu - 32768
    h2 = (v2 * 65536 + 32768 + v3 * t) >> 16
    h1 = (v1 * 65536 + 32768 + h2 * t) >> 16
    y = (v0 * 65536 + (1 << 19) + h1 * t) >> 20
    assert abs(h2) < 1 << 18 and abs(h1) < 1 << 18
    return saturate(y)


def farrow_model(samples, sfo):
    """Returns the resampled integer sample pairs."""
    history_re = [0] * (2 * HALF_TAPS)
    history_im = [0] * (2 * HALF_TAPS)
    pos = ONE
    step = ONE - sfo
    out = []
    for re, im in samples:
        history_re = history_re[1:] + [int(re)]
        history_im = history_im[1:] + [int(im)]
        branches_re = branch_filters(history_re)
        branches_im = branch_filters(history_im)
        pos -= ONE
        for _ in range(2):
            if pos < ONE:
                mu = (pos >> 14) & 0xFFFF
                out.append((farrow_point(branches_re, mu), farrow_point(branches_im, mu)))
                pos += step
        assert pos >= ONE
    return out


def nco_model(samples, cfo):
    out = []
    phase = 0
    for re, im in samples:
        quadrant = phase >> 22
        index = (phase >> 12) & 1023
        direct = SIN_TABLE[index]
        mirror = SIN_TABLE[1023 - index]
        cos, sin = [(mirror, direct), (-direct, mirror), (-mirror, -direct), (direct, -mirror)][quadrant]
        out_re = saturate((re * cos + im * sin + (1 << 14)) >> 15)
        out_im = saturate((im * cos - re * sin + (1 << 14)) >> 15)
        out.append((out_re, out_im))
        phase = (phase + cfo) % (1 << PHASE_W)
    return out


def ingress_model(samples, cfo, sfo):
    return nco_model(farrow_model(samples, sfo), cfo)


class Tone:
    """Sum of complex exponentials, evaluated at any time in input-sample units."""

    def __init__(self, freqs, amps, phases):
        self.freqs = np.asarray(freqs, dtype=float)
        self.amps = np.asarray(amps, dtype=complex) * np.exp(1j * np.asarray(phases))

    def __call__(self, t):
        t = np.asarray(t, dtype=float)
        return (self.amps[None, :] * np.exp(2j * np.pi * t[:, None] * self.freqs[None, :])).sum(axis=1)


def make_signal(rng, kind, band, level):
    if kind == "tone":
        return Tone([band], [level], [rng.uniform(0, 2 * np.pi)])
    count = 48 if kind == "noise" else 256
    freqs = rng.uniform(-band, band, count)
    amps = np.full(count, level / np.sqrt(count))
    return Tone(freqs, amps, rng.uniform(0, 2 * np.pi, count))


def quantize(values):
    re = np.clip(np.round(values.real), -2048, 2047).astype(int)
    im = np.clip(np.round(values.imag), -2048, 2047).astype(int)
    return list(zip(re.tolist(), im.tolist()))


def scenarios(seed):
    """Each scenario: name, signal kind, band (cycles per sample), level, count, cfo, sfo, gap range."""
    rng = np.random.default_rng(seed)
    cfo_2k_edge = round(8.5 / 2048 * (1 << PHASE_W))
    ppm200 = round(200e-6 * ONE)
    ppm100 = round(100e-6 * ONE)
    return rng, [
        ("nco_dc", "tone", 0.0, 1500.0, 1500, cfo_2k_edge, 0, (3, 3)),
        ("tone_fast", "tone", 0.05, 1500.0, 6000, cfo_2k_edge, ppm200, (3, 3)),
        ("tone_slow", "tone", -0.08, 1200.0, 6000, -cfo_2k_edge, -ppm200, (3, 9)),
        ("noise_band20", "noise", 0.2, 450.0, 6000, int(rng.integers(-cfo_2k_edge, cfo_2k_edge)), ppm200, (3, 6)),
        ("noise_dvbt", "noise", 0.416, 450.0, 4000, int(rng.integers(-cfo_2k_edge, cfo_2k_edge)), -ppm200, (3, 5)),
        ("rate_max", "tone", 0.03, 1000.0, 12000, -cfo_2k_edge, (1 << 19) - 1, (3, 4)),
        ("rate_min", "tone", 0.03, 1000.0, 12000, cfo_2k_edge, -(1 << 19), (3, 4)),
        ("full_scale", "noise", 0.3, 2600.0, 2000, int(rng.integers(-(1 << 23), 1 << 23)), ppm200, (3, 3)),
        ("band_edge_p100", "band", gen_farrow.BAND_EDGE, 450.0, 12000, 0, ppm100, (3, 4)),
        ("band_edge_m100", "band", gen_farrow.BAND_EDGE, 450.0, 12000, 0, -ppm100, (3, 4)),
    ]


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    rng, cases = scenarios(seed)
    with open(os.path.join(outdir, "ingress_stim.txt"), "w") as stim, open(
        os.path.join(outdir, "ingress_expected.txt"), "w"
    ) as expected:
        stim.write(f"{len(cases)}\n")
        for index, (name, kind, band, level, count, cfo, sfo, gaps) in enumerate(cases):
            signal = make_signal(np.random.default_rng(seed * 100 + index), kind, band, level)
            samples = quantize(signal(np.arange(count)))
            result = ingress_model(samples, cfo, sfo)
            stim.write(f"{count} {len(result)} {cfo} {sfo}\n")
            for re, im in samples:
                stim.write(f"{int(rng.integers(gaps[0], gaps[1] + 1))} {re} {im}\n")
            for re, im in result:
                expected.write(f"{re} {im}\n")
            print(f"gen: {name} inputs {count} outputs {len(result)} cfo {cfo} sfo {sfo}")


if __name__ == "__main__":
    main()
