#!/usr/bin/env python3
"""Check the RTL transforms against NumPy float and the fixed-point model."""
import sys
from pathlib import Path

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))
import fft_model  # noqa: E402

N_MAX = 8192
LMAX = 13


def read_output(path):
    lines = path.read_text().split("\n")
    exponent = int(lines[0].split()[1])
    cycles = int(lines[1].split()[1])
    shifts = [int(v) for v in lines[2].split()[1:]]
    with_data = int(lines[3].split()[1])
    data = None
    if with_data:
        rows = np.array([[int(v) for v in line.split()] for line in lines[4:] if line.strip()])
        data = rows[:, 0] + 1j * rows[:, 1]
    return exponent, cycles, shifts, data


def read_input(path):
    rows = np.loadtxt(path, dtype=np.int64, ndmin=2)
    return rows[:, 0], rows[:, 1]


def sqnr_db(signal, error):
    noise = np.sum(np.abs(error) ** 2)
    if noise == 0:
        return float("inf")
    return 10 * np.log10(np.sum(np.abs(signal) ** 2) / noise)


def check(out, verbose=True):
    jobs = [[int(v) for v in line.split()] for line in (out / "jobs.txt").read_text().split("\n")
            if line.strip()]
    failures = []
    results = []
    previous = None
    for job_id, mode, inverse, source, _half, _set, _reset, _race, _selftest in jobs:
        log2_points = LMAX if mode else LMAX - 2
        points = 1 << log2_points
        exponent, cycles, shifts, data = read_output(out / f"out_{job_id}.txt")
        ref = np.load(out / f"ref_{job_id}.npy")

        # Fixed-point model of the same job
        if source == 2:
            in_re, in_im = previous["model_re"], previous["model_im"]
        else:
            in_re, in_im = read_input(out / f"in_{job_id}.txt")
        model_re, model_im, model_exp, model_shifts = fft_model.transform(
            in_re, in_im, log2_points, LMAX, bool(inverse),
            fft_model.magnitude_peak(in_re, in_im))
        if shifts != model_shifts or exponent != model_exp:
            failures.append(f"job {job_id}: shifts {shifts} exponent {exponent}, model "
                            f"{model_shifts} exponent {model_exp}")

        # Error bound, accumulated through chained jobs
        bound = fft_model.error_bound(log2_points, shifts)
        scale = 2.0 ** exponent
        if source == 2:
            bound = np.sqrt(points) * previous["bound"] + 2.0 ** previous["exp"] * bound
            scale *= 2.0 ** previous["exp"]

        if data is not None:
            mismatches = int(np.sum((data.real != model_re) | (data.imag != model_im)))
            if mismatches:
                failures.append(f"job {job_id}: {mismatches} of {points} points differ from the model")
            error = data * scale - ref
            norm = float(np.linalg.norm(error))
            if not norm <= bound:
                failures.append(f"job {job_id}: error norm {norm:.4g} above bound {bound:.4g}")
            results.append((job_id, points, inverse, source, cycles, sqnr_db(ref, error), norm, bound))
            if verbose:
                print(f"job {job_id}: {points} points {'inverse' if inverse else 'forward'}, "
                      f"{cycles} cycles, exponent {exponent}, shifts {shifts}, error norm "
                      f"{norm:.4g} (bound {bound:.4g}), SQNR {sqnr_db(ref, error):.2f} dB, "
                      f"{mismatches} model mismatches")
        previous = {"model_re": model_re, "model_im": model_im, "bound": bound,
                    "exp": exponent if source != 2 else exponent + previous["exp"]}
    return failures, results


def main():
    out = Path(sys.argv[1])
    failures, _ = check(out)
    for line in failures:
        print("FAIL", line)
    if failures:
        print(f"CHECK FAILED: {len(failures)} failures")
        return 1
    print("CHECK PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
