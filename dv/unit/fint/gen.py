#!/usr/bin/env python3
"""Vectors for tb_fint: coefficient rows, grid streams and the expected transform-memory image."""
import json
import os
import random
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fint_model as fm  # noqa: E402
from tint_model import CARRIERS, CENTRE, GRID, MANT_MAX  # noqa: E402

SCALE = 8192
# Input SNR of the MER jobs, and the share of the data-carrier noise power left
# on an LS pilot, which is boosted by 4/3
MER_SNR_DB = 25.0
PILOT_NOISE_SHARE = 9.0 / 16.0


def true_response(mode, carrier, paths):
    size = fm.FFT_SIZE[mode]
    k_bin = (carrier - CENTRE[mode]) % size
    return sum(gain * np.exp(-2j * np.pi * k_bin * delay / size) for gain, delay in paths)


def quantize(h):
    return (int(np.clip(np.floor(h.real * SCALE + 0.5), -MANT_MAX, MANT_MAX)),
            int(np.clip(np.floor(h.imag * SCALE + 0.5), -MANT_MAX, MANT_MAX)))


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    rng = random.Random(seed)
    nrng = np.random.default_rng(seed)
    rows = fm.lagrange_rows()
    with open(os.path.join(outdir, "coefs.txt"), "w") as handle:
        for row in rows:
            handle.write(" ".join(str(c) for c in row) + "\n")

    jobs = []
    # Directed: one path at 2,000 samples, centred at 1,024 and near the path
    for tau in (1024, 1950):
        jobs.append(dict(mode="8K", est="2D", phase=0, tau=tau, paths=[(0.9, 2000)], directed=True))
    # Random channels, tau_c, invalid points and own pilots
    for mode, est, phase in (("2K", "2D", 2), ("8K", "1D", 1), ("2K", "1D", 3), ("8K", "1D", 0),
                             ("2K", "2D", 0)):
        paths = [(rng.uniform(0.2, 0.6) * np.exp(2j * np.pi * rng.random()), rng.randint(0, 200))
                 for _ in range(3)]
        jobs.append(dict(mode=mode, est=est, phase=phase, tau=rng.randint(-400, 400), paths=paths,
                         directed=False))
    # Full-scale values to reach the saturation points
    jobs.append(dict(mode="2K", est="2D", phase=1, tau=rng.randint(-2048, 2047),
                     paths=[(14.0, 300), (-9.0, 301)], directed=False))
    # Noisy pilots centred on the main path, which window placement puts BACKOFF
    # samples into the window, alone and with an echo at -6 dB inside the guard
    # and within N/16 of it, for every guard
    for mode in ("2K", "8K"):
        size = fm.FFT_SIZE[mode]
        for guard in (32, 16, 8, 4):
            length = size // guard
            for echo in (False, True):
                main = rng.randint(0, length // 4)
                paths = [(0.8 * np.exp(2j * np.pi * rng.random()), main)]
                if echo:
                    paths.append((0.4 * np.exp(2j * np.pi * rng.random()),
                                  main + rng.randint(length // 8, min(length, size // 16))))
                jobs.append(dict(mode=mode, est="2D", phase=rng.randrange(4), tau=main, paths=paths,
                                 directed=False, mer=True, guard=guard))

    meta = []
    with open(os.path.join(outdir, "jobs.txt"), "w") as job_file, \
            open(os.path.join(outdir, "expect.txt"), "w") as expect_file:
        for index, job in enumerate(jobs):
            mode, est, phase = job["mode"], job["est"], job["phase"]
            cps = set(rng.sample(range(GRID[mode]), 40))
            grid = []
            noise = 0.0
            if job.get("mer"):
                power = np.mean([abs(true_response(mode, k, job["paths"])) ** 2
                                 for k in range(0, CARRIERS[mode])])
                noise = np.sqrt(power * 10 ** (-MER_SNR_DB / 10) * PILOT_NOISE_SHARE / 2)
            for g in range(GRID[mode]):
                h = true_response(mode, 3 * g, job["paths"])
                if noise:
                    h += noise * complex(nrng.standard_normal(), nrng.standard_normal())
                value = quantize(h)
                scattered = g % 4 == phase
                if job["directed"] or job.get("mer"):
                    own, valid = int(scattered), 1
                elif est == "1D":
                    own = int(scattered or g in cps)
                    valid = own
                else:
                    own = int(scattered or g in cps)
                    # Invalid points at the lower edge and scattered through the band
                    valid = 1 if own else int(g > 2 and rng.random() > 0.05)
                if not valid:
                    value = (rng.randint(-MANT_MAX, MANT_MAX), rng.randint(-MANT_MAX, MANT_MAX))
                grid.append((own, valid, value))
            set_bit = index % 2
            job_file.write(f"job {1 if mode == '8K' else 0} {1 if est == '1D' else 0} {phase} "
                           f"{job['tau'] % 8192} {set_bit}\n")
            for g, (own, valid, (re, im)) in enumerate(grid):
                job_file.write(f"{g} {own} {valid} {re} {im}\n")
            image = fm.interpolate(mode, est, phase, job["tau"], grid, rows)
            for re, im in image:
                expect_file.write(f"{re} {im}\n")
            meta.append(dict(mode=mode, est=est, phase=phase, tau=job["tau"], directed=job["directed"],
                             mer=job.get("mer", False), guard=job.get("guard", 0),
                             paths=[(complex(g).real, complex(g).imag, d) for g, d in job["paths"]]))
        job_file.write("end\n")
    with open(os.path.join(outdir, "jobs.json"), "w") as handle:
        json.dump(meta, handle)
    print(f"gen: {len(jobs)} interpolation jobs")


if __name__ == "__main__":
    main()
