#!/usr/bin/env python3
"""Check the directed vb_fint jobs against the true channel, from the image the testbench wrote."""
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fint_model as fm  # noqa: E402
from tint_model import CARRIERS, CENTRE  # noqa: E402

SCALE = 8192
MARGIN = 4
# MER jobs: input SNR, and the bound on the equalized MER, 3 dB above the
# 15 dB that the top-level datapath tests ask for
MER_SNR_DB = 25.0
MER_BOUND_DB = 18.0


def float_interpolation(mode, tau_c, truth):
    """The interpolation of the design in floating point, with exact rotations and Lagrange weights."""
    size = fm.FFT_SIZE[mode]
    carriers = np.arange(CARRIERS[mode])
    bins = (carriers - CENTRE[mode]) % size
    turn = np.exp(2j * np.pi * bins * tau_c / size)
    points = (truth * turn)[::3]
    count = len(points)
    out = np.empty(len(carriers), dtype=complex)
    for k in carriers:
        interval, phi = divmod(k, 3)
        mu = phi / 3
        if interval >= count - 1:
            out[k] = points[count - 1]
            continue
        if interval == 0:
            nodes, first, x = (0, 1, 2, 3), 0, mu
        elif interval == count - 2:
            nodes, first, x = (0, 1, 2, 3), count - 4, 2 + mu
        else:
            nodes, first, x = (-1, 0, 1, 2), interval - 1, mu
        weights = [np.prod([(x - b) / (a - b) for b in nodes if b != a]) for a in nodes]
        out[k] = sum(w * points[first + t] for t, w in enumerate(weights))
    return out / turn


def equalized_mer(mode, truth, estimate, rng):
    """MER of QPSK data through the true channel with noise at MER_SNR_DB, equalized by estimate."""
    count = CARRIERS[mode]
    points = np.exp(0.5j * np.pi * rng.integers(0, 4, count) + 0.25j * np.pi)
    power = np.mean(np.abs(truth) ** 2)
    sigma = np.sqrt(power * 10 ** (-MER_SNR_DB / 10) / 2)
    received = truth * points + sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    error = np.mean(np.abs(received / estimate - points) ** 2)
    ideal = np.mean(np.abs(received / truth - points) ** 2)
    return -10 * np.log10(error), -10 * np.log10(ideal)


def main():
    outdir = sys.argv[1]
    seed = int(sys.argv[2]) if len(sys.argv) > 2 else 1
    rng = np.random.default_rng(seed + 1000)
    jobs = json.load(open(os.path.join(outdir, "jobs.json")))
    lines = open(os.path.join(outdir, "actual.txt")).read().split("\n")
    position = 0
    directed = 0
    mer_jobs = 0
    failures = []
    for index, job in enumerate(jobs):
        mode = job["mode"]
        size = fm.FFT_SIZE[mode]
        image = np.array([complex(*map(int, line.split())) for line in lines[position:position + size]])
        if len(image) != size:
            raise SystemExit(f"check: image of job {index} is incomplete")
        position += size
        if job.get("mer"):
            carriers = np.arange(CARRIERS[mode])
            bins = (carriers - CENTRE[mode]) % size
            truth = sum((re + 1j * im) * np.exp(-2j * np.pi * bins * delay / size)
                        for re, im, delay in job["paths"])
            mer, ideal = equalized_mer(mode, truth, image[bins] / SCALE, rng)
            delays = ", ".join(str(delay) for _, _, delay in job["paths"])
            print(f"check: job {index} {mode} 1/{job['guard']} paths at {delays} tau_c {job['tau']}: "
                  f"MER {mer:.1f} dB (true channel {ideal:.1f} dB)")
            mer_jobs += 1
            if mer < MER_BOUND_DB:
                failures.append(f"job {index} MER {mer:.1f} dB below {MER_BOUND_DB} dB")
            continue
        if not job["directed"]:
            continue
        directed += 1
        carriers = np.arange(CARRIERS[mode])
        bins = (carriers - CENTRE[mode]) % size
        truth = sum((re + 1j * im) * np.exp(-2j * np.pi * bins * delay / size)
                    for re, im, delay in job["paths"])
        actual = image[bins] / SCALE
        reference = float_interpolation(mode, job["tau"], truth)
        bound = np.abs(reference - truth) + MARGIN / SCALE
        error = np.abs(actual - truth)
        worst = int(np.argmax(error - bound))
        mse = 10 * np.log10(np.mean(error ** 2) / np.mean(np.abs(truth) ** 2))
        mse_float = 10 * np.log10(np.mean(np.abs(reference - truth) ** 2) / np.mean(np.abs(truth) ** 2))
        print(f"check: job {index} tau_c {job['tau']}: error against the true channel {mse:.1f} dB "
              f"(cubic Lagrange in floating point {mse_float:.1f} dB), worst carrier {worst} "
              f"{error[worst] * SCALE:.1f} LSB")
        if np.any(error > bound):
            raise SystemExit(f"check: job {index} misses the true channel at carrier {worst}")
        if np.any(np.abs(actual - reference) > MARGIN / SCALE):
            raise SystemExit(f"check: job {index} departs from the floating-point interpolation")
    # Reach of the centring: the floating-point interpolation error of one path
    # N/16 and N/8 away from the centre, for doc/fint.rst
    for mode in ("2K", "8K"):
        size = fm.FFT_SIZE[mode]
        bins = (np.arange(CARRIERS[mode]) - CENTRE[mode]) % size
        reach = []
        for offset in (size // 16, size // 8):
            truth = np.exp(-2j * np.pi * bins * offset / size)
            error = float_interpolation(mode, 0, truth) - truth
            reach.append(f"{10 * np.log10(np.mean(np.abs(error) ** 2)):.1f} dB at {offset}")
        print(f"check: {mode} one path off the centre: " + ", ".join(reach))
    if directed == 0 or mer_jobs == 0:
        raise SystemExit("check: no directed or MER job found")
    if failures:
        raise SystemExit("check: " + "; ".join(failures))
    print(f"check: directed jobs match the true channel, {mer_jobs} MER jobs at {MER_BOUND_DB} dB or above")


if __name__ == "__main__":
    main()
