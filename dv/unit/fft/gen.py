#!/usr/bin/env python3
"""Write the transform jobs, their inputs and the NumPy float references."""
import sys
from pathlib import Path

import numpy as np

N_MAX = 8192
QAM_LEVELS = np.array([-7, -5, -3, -1, 1, 3, 5, 7])

# Job columns: mode (1 = 8K), inverse, source (0 sample buffer, 1 client-written
# set, 2 result of the previous job), half, set, reset during a first attempt,
# capture racing the previous transform, client self-test after the job.
# A job that follows a self-test reads the sample buffer, because the
# self-test leaves client data in both sets.
JOBS = [
    # mode inv src half set reset race selftest kind
    (1, 0, 0, 0, 0, 0, 0, 0, "qam12"),
    (1, 0, 0, 1, 1, 0, 1, 0, "small12"),
    (1, 1, 2, 0, 0, 0, 0, 0, None),
    (0, 0, 0, 0, 1, 1, 0, 0, "qam12"),
    (0, 1, 1, 0, 1, 0, 0, 0, "qam18"),
    (0, 0, 2, 0, 0, 0, 0, 0, None),
    (0, 0, 0, 1, 0, 0, 0, 1, "impulse12"),
    (0, 0, 0, 0, 1, 0, 0, 0, "dc12"),
    (1, 1, 1, 0, 0, 0, 0, 0, "tone18"),
    (0, 1, 1, 0, 0, 0, 0, 0, "corner18"),
    (0, 0, 1, 0, 1, 0, 0, 0, "zero"),
    (0, 0, 0, 1, 0, 0, 0, 0, "uniform12"),
    (0, 1, 0, 0, 1, 0, 1, 0, "qam12"),
]


def make_input(kind, points, rng):
    if kind == "qam12":
        re = np.round(rng.choice(QAM_LEVELS, points) * 2047 / 7)
        im = np.round(rng.choice(QAM_LEVELS, points) * 2047 / 7)
    elif kind == "small12":
        re = np.clip(np.round(rng.normal(0, 40, points)), -2048, 2047)
        im = np.clip(np.round(rng.normal(0, 40, points)), -2048, 2047)
    elif kind == "uniform12":
        re = rng.integers(-2048, 2048, points)
        im = rng.integers(-2048, 2048, points)
    elif kind == "qam18":
        re = np.round(rng.choice(QAM_LEVELS, points) * 131071 / 7)
        im = np.round(rng.choice(QAM_LEVELS, points) * 131071 / 7)
    elif kind == "impulse12":
        re = np.zeros(points)
        im = np.zeros(points)
        re[37] = -2048
        im[37] = 2047
    elif kind == "dc12":
        re = np.full(points, -2048)
        im = np.full(points, -2048)
    elif kind == "tone18":
        re = np.zeros(points)
        im = np.zeros(points)
        re[1000] = 131071
        im[1000] = -65536
    elif kind == "corner18":
        re = np.full(points, -131072)
        im = np.full(points, -131072)
        re[1::2] = 131071
    elif kind == "zero":
        re = np.zeros(points)
        im = np.zeros(points)
    else:
        raise ValueError(kind)
    return np.asarray(re, dtype=np.int64), np.asarray(im, dtype=np.int64)


def reference(x, inverse):
    return np.fft.ifft(x) * x.size if inverse else np.fft.fft(x)


def write_jobs(out, seed, jobs):
    rng = np.random.default_rng(seed)
    out.mkdir(parents=True, exist_ok=True)
    lines = []
    previous_ref = None
    for job_id, (mode, inverse, source, half, tm_set, reset, race, selftest, kind) in enumerate(jobs):
        points = N_MAX if mode else N_MAX // 4
        if source == 2:
            ref = reference(previous_ref, inverse)
        else:
            re, im = make_input(kind, points, rng)
            with open(out / f"in_{job_id}.txt", "w") as handle:
                for a, b in zip(re, im):
                    handle.write(f"{a} {b}\n")
            ref = reference(re + 1j * im, inverse)
        np.save(out / f"ref_{job_id}.npy", ref)
        previous_ref = ref
        lines.append(f"{job_id} {mode} {inverse} {source} {half} {tm_set} {reset} {race} {selftest}")
    (out / "jobs.txt").write_text("\n".join(lines) + "\n")


def main():
    out = Path(sys.argv[1])
    seed = int(sys.argv[2]) if len(sys.argv) > 2 else 1
    write_jobs(out, seed, JOBS)
    return 0


if __name__ == "__main__":
    sys.exit(main())
