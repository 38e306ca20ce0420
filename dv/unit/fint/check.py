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


def main():
    outdir = sys.argv[1]
    jobs = json.load(open(os.path.join(outdir, "jobs.json")))
    lines = open(os.path.join(outdir, "actual.txt")).read().split("\n")
    position = 0
    directed = 0
    for index, job in enumerate(jobs):
        mode = job["mode"]
        size = fm.FFT_SIZE[mode]
        image = np.array([complex(*map(int, line.split())) for line in lines[position:position + size]])
        if len(image) != size:
            raise SystemExit(f"check: image of job {index} is incomplete")
        position += size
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
    if directed == 0:
        raise SystemExit("check: no directed job found")
    print("check: directed jobs match the true channel")


if __name__ == "__main__":
    main()
