#!/usr/bin/env python3
"""Write rtl/eq/vb_eq_tables_pkg.sv, the constant tables of vb_eq.

The reciprocal seeds and log2 fractions are closed forms. The noise
correction is the ratio of the true noise to the decision-error power that a
square QAM slicer measures in Gaussian noise, as a function of the MER that
the same slicer measures. It is computed by exact integration of the Gaussian
over every decision interval, so no random numbers are involved.
"""
import math
import sys

RECIP_INDEX_W = 7
LOG2_INDEX_W = 7
LOG2_FRAC_W = 8

# Noise correction: one row per constellation, indexed by the measured MER in
# steps of 1/16 octave (16 LSB of the 256-per-octave log), gain 2^12 = 1
NOISE_CORR_STEP = 16
NOISE_CORR_ENTRIES = 160
NOISE_CORR_FRAC_W = 12
NOISE_CORR_W = 16
LOG_ONE = 256

# Levels per axis and mean power of each constellation code
CONSTELLATIONS = {"QPSK": (2, 2.0), "QAM16": (4, 10.0), "QAM64": (8, 42.0)}


def recip_seed():
    size = 1 << RECIP_INDEX_W
    return [round(2**16 / (1 + (i + 0.5) / size)) for i in range(size)]


def log2_frac():
    size = 1 << LOG2_INDEX_W
    return [round(2**LOG2_FRAC_W * math.log2(1 + (i + 0.5) / size)) for i in range(size)]


def normal_pdf(t):
    return math.exp(-0.5 * t * t) / math.sqrt(2.0 * math.pi) if math.isfinite(t) else 0.0


def normal_cdf(t):
    return 0.5 * (1.0 + math.erf(t / math.sqrt(2.0)))


def partial_moments(mean, sigma, low, high):
    """Integrals of 1, u and u^2 times the N(mean, sigma^2) density over [low, high]."""
    a = (low - mean) / sigma
    b = (high - mean) / sigma
    m0 = normal_cdf(b) - normal_cdf(a)
    t1 = normal_pdf(a) - normal_pdf(b)
    ta = a * normal_pdf(a) if math.isfinite(a) else 0.0
    tb = b * normal_pdf(b) if math.isfinite(b) else 0.0
    t2 = m0 + ta - tb
    return m0, mean * m0 + sigma * t1, mean * mean * m0 + 2.0 * mean * sigma * t1 + sigma * sigma * t2


def decision_powers(levels, mean_power, snr):
    """Decided power and decision-error power per complex point at Es/N0 = snr."""
    unit = 1.0 / math.sqrt(mean_power)
    points = [(2 * i + 1 - levels) * unit for i in range(levels)]
    edges = [-math.inf] + [(2 * i - levels) * unit for i in range(1, levels)] + [math.inf]
    sigma = math.sqrt(0.5 / snr)
    decided = 0.0
    error = 0.0
    for sent in points:
        for level, low, high in zip(points, edges[:-1], edges[1:]):
            # Error z - level, with z - level ~ N(sent - level, sigma^2)
            m0, _, m2 = partial_moments(sent - level, sigma, low - level, high - level)
            decided += m0 * level * level
            error += m2
    return 2.0 * decided / levels, 2.0 * error / levels


def measured_mer(levels, mean_power, snr):
    decided, error = decision_powers(levels, mean_power, snr)
    return decided / error


def true_snr(levels, mean_power, mer):
    """Es/N0 at which the slicer measures the given MER, by bisection in dB."""
    low, high = -20.0, 80.0
    if measured_mer(levels, mean_power, 10.0**(low / 10.0)) >= mer:
        return 10.0**(low / 10.0)
    for _ in range(80):
        middle = 0.5 * (low + high)
        if measured_mer(levels, mean_power, 10.0**(middle / 10.0)) < mer:
            low = middle
        else:
            high = middle
    return 10.0**(0.5 * (low + high) / 10.0)


def correction(levels, mean_power, mer):
    """True noise over measured decision-error power at a measured MER (linear)."""
    snr = true_snr(levels, mean_power, mer)
    _, error = decision_powers(levels, mean_power, snr)
    return (1.0 / snr) / error


def noise_correction(name):
    """Row of the table: the gain at the centre of every MER step, rounded."""
    levels, mean_power = CONSTELLATIONS[name]
    row = []
    for index in range(NOISE_CORR_ENTRIES):
        octaves = (index * NOISE_CORR_STEP + NOISE_CORR_STEP / 2) / LOG_ONE
        gain = correction(levels, mean_power, 2.0**octaves)
        row.append(min(round(gain * 2**NOISE_CORR_FRAC_W), 2**NOISE_CORR_W - 1))
    return row


def table(name, width, values):
    lines = [f"  localparam logic [{width - 1}:0] {name}[{len(values)}] = '{{"]
    for index, value in enumerate(values):
        tail = "," if index + 1 < len(values) else ""
        lines.append(f"      {width}'d{value}{tail}")
    lines.append("  };")
    return "\n".join(lines)


def report():
    """Residual error of the table against the exact correction, 10 to 30 dB."""
    for name, (levels, mean_power) in CONSTELLATIONS.items():
        row = noise_correction(name)
        worst = 0.0
        for centi in range(1000, 3001, 25):
            snr = 10.0**(centi / 1000.0)
            decided, error = decision_powers(levels, mean_power, snr)
            ratio = LOG_ONE * math.log2(decided / error)
            index = min(max(int(math.floor(ratio)), 0) // NOISE_CORR_STEP, NOISE_CORR_ENTRIES - 1)
            estimate = error * row[index] / 2**NOISE_CORR_FRAC_W
            worst = max(worst, abs(10.0 * math.log10(estimate * snr)))
        print(f"{name}: worst corrected noise error from 10 to 30 dB {worst:.3f} dB")


def main():
    if len(sys.argv) > 1 and sys.argv[1] == "--report":
        report()
        return
    out = sys.argv[1] if len(sys.argv) > 1 else "rtl/eq/vb_eq_tables_pkg.sv"
    text = "\n".join([
        "// Generated by scripts/gen_eq_tables.py, do not edit",
        "package vb_eq_tables_pkg;",
        "",
        f"  localparam int RECIP_INDEX_W = {RECIP_INDEX_W};",
        f"  localparam int LOG2_INDEX_W = {LOG2_INDEX_W};",
        f"  localparam int LOG2_FRAC_W = {LOG2_FRAC_W};",
        f"  localparam int NOISE_CORR_STEP = {NOISE_CORR_STEP};",
        f"  localparam int NOISE_CORR_ENTRIES = {NOISE_CORR_ENTRIES};",
        f"  localparam int NOISE_CORR_FRAC_W = {NOISE_CORR_FRAC_W};",
        f"  localparam int NOISE_CORR_W = {NOISE_CORR_W};",
        "",
        "  // round(2^16 / (1 + (i + 0.5) / 128))",
        table("RECIP_SEED", 16, recip_seed()),
        "",
        "  // round(256 * log2(1 + (i + 0.5) / 128))",
        table("LOG2_FRAC", LOG2_FRAC_W, log2_frac()),
        "",
        "  // True noise over slicer decision-error power at a measured MER of",
        "  // (16 i + 8) / 256 octaves, 2^12 = 1, by exact Gaussian integration",
        table("NOISE_CORR_QPSK", NOISE_CORR_W, noise_correction("QPSK")),
        "",
        table("NOISE_CORR_QAM16", NOISE_CORR_W, noise_correction("QAM16")),
        "",
        table("NOISE_CORR_QAM64", NOISE_CORR_W, noise_correction("QAM64")),
        "",
        "endpackage",
        "",
    ])
    with open(out, "w") as handle:
        handle.write(text)


if __name__ == "__main__":
    main()
