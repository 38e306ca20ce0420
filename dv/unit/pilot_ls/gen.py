#!/usr/bin/env python3
"""Cases for tb_pilot_ls: tap lists, grid streams and the expected list writes."""
import cmath
import math
import os
import random
import sys
from pathlib import Path

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import pls_model as pm  # noqa: E402

POSITIONS = Path(__file__).resolve().parents[2] / "tests" / "cases" / "dvbt_positions.txt"
SCALE = 8192
SWEEP_LIMIT = 12
# Cycles from the last grid value to the first read (the reciprocal), and of
# one visit beyond its rows of four pilots (the pipeline from the last read
# through the accumulator and the quotient)
SETUP_CYCLES = 25
VISIT_EXTRA = 18


def continual_pilots(mode):
    carriers = []
    for line in POSITIONS.read_text().splitlines():
        fields = line.split()
        if len(fields) == 2 and fields[0] == "cp":
            carrier = int(fields[1])
            if mode == "8K" or carrier < 1705:
                carriers.append(carrier)
    return carriers


def channel_at(mode, paths, grid):
    n = 1 << pm.LOG2N[mode]
    k_bin = (3 * grid - pm.CENTRE[mode]) % n
    return sum(gain * cmath.exp(-2j * math.pi * k_bin * delay / n) for gain, delay in paths)


def quantize(h, scale=SCALE):
    return (pm.sat18(math.floor(h.real * scale + 0.5)), pm.sat18(math.floor(h.imag * scale + 0.5)))


def grid_stream(rng, mode, phase, paths, noise, cp=True, scale=SCALE, stray=False):
    cp_grid = {c // 3 for c in continual_pilots(mode)} if cp else set()
    stream = []
    for g in range(pm.GRID[mode]):
        own = (g % 4 == phase) or (g in cp_grid)
        if own:
            h = channel_at(mode, paths, g) + complex(rng.gauss(0, noise), rng.gauss(0, noise))
            stream.append((g, 1, 1, quantize(h, scale)))
        elif stray and rng.random() < 0.5:
            # Values a one-dimensional stream never carries, to be ignored
            stream.append((g, 0, 1, (rng.randrange(-9000, 9000), rng.randrange(-9000, 9000))))
        else:
            stream.append((g, 0, 0, (0, 0)))
    if stray:
        # An own pilot without a value is skipped as well
        g, _, _, _ = stream[5 * 4 + phase]
        stream[5 * 4 + phase] = (g, 1, 0, (1234, -4321))
    return stream


def random_paths(rng, count, span, strongest=0.7):
    delays = rng.sample(range(span), count)
    return [(rng.uniform(0.05, strongest) * cmath.exp(2j * math.pi * rng.random()), d) for d in delays]


def main():
    out = Path(sys.argv[1])
    seed = int(sys.argv[2]) if len(sys.argv) > 2 else 1
    rng = random.Random(seed * 7919 + 11)
    out.mkdir(parents=True, exist_ok=True)
    cases = []

    def add(name, mode, sweeps, cir_exp, delays, stream, truth=None, tolerance=0.0):
        count, writes = pm.pilot_ls(mode, sweeps, SWEEP_LIMIT, cir_exp, delays, stream)
        # A written value is the path gain times SCALE * 2^(log2 N - e - 1)
        unit = SCALE * 2.0 ** (pm.LOG2N[mode] - cir_exp - 1)
        for index, (re, im) in writes:
            print(f"{name}: tap {index} at delay {delays[index]} reads "
                  f"{complex(re, im) / unit:.4f} ({re}, {im})")
        if truth is not None:
            worst = 0.0
            for (index, (re, im)), gain in zip(writes, truth):
                error = abs(complex(re, im) / unit - gain)
                worst = max(worst, error)
                if error > tolerance:
                    raise SystemExit(f"{name}: tap {index} reads {complex(re, im) / unit:.4f}, "
                                     f"true {gain:.4f}, error {error:.5f} above {tolerance}")
            print(f"{name}: largest error against the true taps {worst:.5f}")
        taps = min(len(delays), pm.TAP_MAX)
        rows = (count + 3) // 4
        tail = SETUP_CYCLES
        if count != 0 and taps != 0:
            tail += pm.clamp_sweeps(sweeps, SWEEP_LIMIT) * taps * (rows + VISIT_EXTRA) + taps
        cases.append((name, mode, sweeps, cir_exp, delays, stream, count, writes, tail))

    # A 0 dB echo 1,000 samples late at 8K, beyond the reach of the twelve-carrier grid
    paths = [(0.6 * cmath.exp(0.4j), 0), (0.6 * cmath.exp(2.1j), 1000)]
    add("echo_1000_8k", "8K", 15, 12, [0, 1000], grid_stream(rng, "8K", 1, paths, 0.0),
        truth=[g for g, _ in paths], tolerance=0.002)

    # A tap at the echo's alias on the twelve-carrier grid, 1,000 - 8,192 / 12 = 317.3, on
    # both sides. The continual pilots tell the two apart, but the sweeps converge slowly, so
    # one sweep leaves much of the echo on the alias.
    stream = grid_stream(rng, "8K", 1, paths, 0.0)
    add("echo_alias_317_8k", "8K", 6, 12, [0, 317, 1000], stream,
        truth=[paths[0][0], 0, paths[1][0]], tolerance=0.01)
    add("echo_alias_318_8k", "8K", 6, 12, [0, 318, 1000], stream,
        truth=[paths[0][0], 0, paths[1][0]], tolerance=0.01)
    add("echo_alias_317_8k_one_sweep", "8K", 1, 12, [0, 317, 1000], stream)

    # A path of 8,800 on the carrier scale at e = 9 reads 117,167 in the grid CIR and
    # 140,800 as a full-scale tap value, which would saturate
    paths = [(8800 / SCALE * cmath.exp(0.3j), 40)]
    add("full_scale_peak_8k", "8K", 2, 9, [40], grid_stream(rng, "8K", 2, paths, 0.0),
        truth=[paths[0][0]], tolerance=0.002)

    # 32 taps spread over 2,000 samples with noise, one sweep and a full one
    paths = random_paths(rng, 32, 2000, 0.25)
    stream = grid_stream(rng, "8K", 0, paths, 0.01)
    add("dense32_8k_one_sweep", "8K", 1, 9, [d for _, d in paths], stream)
    add("dense32_8k", "8K", 12, 4, [d for _, d in paths], stream)

    # Sweeps above the limit act as the limit, 0 as one sweep
    paths = random_paths(rng, 5, 600)
    add("sweeps_above_limit_2k", "2K", 15, 11, [d for _, d in paths],
        grid_stream(rng, "2K", 2, paths, 0.0), truth=[g for g, _ in paths], tolerance=0.003)
    add("sweeps_zero_2k", "2K", 0, 7, [d for _, d in paths], grid_stream(rng, "2K", 3, paths, 0.02))

    # Two taps one sample apart, separated over the sweeps
    paths = [(0.5, 120), (0.4 * cmath.exp(1j), 121), (0.2j, 1900)]
    add("adjacent_2k", "2K", 9, 11, [120, 121, 1900], grid_stream(rng, "2K", 0, paths, 0.0),
        truth=[g for g, _ in paths], tolerance=0.01)

    # Full-scale pilots that saturate the residual and the values
    paths = [(3.9, 10), (3.9j, 700), (-3.9, 1500)]
    add("saturation_2k", "2K", 3, 15, [10, 700, 1500],
        grid_stream(rng, "2K", 1, paths, 0.0, scale=SCALE * 4))

    # Scale shifts: right shift with rounding, large left shift that saturates
    paths = random_paths(rng, 4, 1500)
    stream = grid_stream(rng, "8K", 2, paths, 0.005)
    add("shift_right_8k", "8K", 2, 20, [d for _, d in paths], stream)
    add("shift_saturates_8k", "8K", 1, -14, [d for _, d in paths], stream)

    # Stray values and an own pilot without a value are ignored
    paths = random_paths(rng, 3, 400)
    add("stray_values_2k", "2K", 2, 5, [d for _, d in paths],
        grid_stream(rng, "2K", 1, paths, 0.01, stray=True))

    # No own pilot, and an empty list
    add("no_pilots_2k", "2K", 3, 11, [5, 9], [(g, 0, 0, (0, 0)) for g in range(pm.GRID["2K"])])
    add("no_taps_8k", "8K", 3, 13, [], grid_stream(rng, "8K", 3, [(0.5, 0)], 0.0))

    # Scattered pilots only, one tap at the end of the buffer (a pre-echo)
    add("pre_echo_8k", "8K", 4, 13, [0, 8100],
        grid_stream(rng, "8K", 0, [(0.5, 0), (0.3j, 8100)], 0.0, cp=False),
        truth=[0.5, 0.3j], tolerance=0.003)

    with open(out / "cases.txt", "w") as f:
        f.write(f"{len(cases)}\n")
        for name, mode, sweeps, cir_exp, delays, stream, count, writes, tail in cases:
            f.write(f"{name} {1 if mode == '8K' else 0} {sweeps} {cir_exp} {len(delays)} {len(stream)} "
                    f"{count} {len(writes)} {tail}\n")
            f.write(" ".join(str(d) for d in delays) + "\n")
            for g, own, valid, (re, im) in stream:
                f.write(f"{g} {own} {valid} {re} {im}\n")
            for index, (re, im) in writes:
                f.write(f"{index} {re} {im}\n")
    print(f"{len(cases)} cases written")


if __name__ == "__main__":
    main()
