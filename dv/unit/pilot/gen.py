#!/usr/bin/env python3
"""Spectra built from known pilots and data, and the model's expected results."""
import cmath
import math
import random
import sys
from pathlib import Path

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))
from pilot_model import MODES, PilotModel  # noqa: E402

POSITIONS = Path(__file__).resolve().parents[3] / "dv/tests/cases/dvbt_positions.txt"
QAM = [-7, -5, -3, -1, 1, 3, 5, 7]


def read_positions():
    cp, tps = [], []
    for line in POSITIONS.read_text(encoding="ascii").splitlines():
        fields = line.split("#")[0].split()
        if fields:
            (cp if fields[0] == "cp" else tps).append(int(fields[1]))
    return cp, tps


def spectrum(rng, job, cp, tps, signs, tps_bit):
    """Mantissas in bin order for one symbol."""
    carriers, points = MODES[job["mode"]]
    center = (carriers - 1) // 2
    phase = job["true_phase"]
    cp_set, tps_set = set(cp), set(tps)
    taps = [(1.0, 0.0)] + [(rng.uniform(0.1, 0.5), rng.uniform(1, points / 16))
                            for _ in range(rng.randrange(3))]
    if job["echo"]:
        taps.append((job["echo"], points / 12))
    norm = math.sqrt(sum(a * a for a, _ in taps))
    common = cmath.exp(1j * rng.uniform(-math.pi, math.pi)) * job["gain"]
    sent = []
    for k in range(carriers):
        pilot_sign = -1 if signs[k] else 1
        if k in cp_set or k % 12 == 3 * phase:
            sent.append(pilot_sign * 4 / 3)
        elif k in tps_set:
            sent.append(pilot_sign * tps_bit)
        else:
            sent.append(complex(rng.choice(QAM), rng.choice(QAM)) / math.sqrt(42))
    scale = 8192 / 2 ** job["level"]
    bins = [(rng.randrange(-64, 64), rng.randrange(-64, 64)) for _ in range(points)]
    for k in range(carriers):
        source = k - job["shift"]
        if not 0 <= source < carriers:
            continue
        relative = k - center
        channel = sum(a * cmath.exp(-2j * math.pi * relative * delay / points)
                      for a, delay in taps) / norm
        ramp = cmath.exp(2j * math.pi * relative * job["win"] / points)
        noise = complex(rng.gauss(0, 0.02), rng.gauss(0, 0.02))
        value = (sent[source] * channel * ramp * common + noise) * scale
        bins[relative % points] = tuple(max(-131072, min(131071, round(v)))
                                        for v in (value.real, value.imag))
    return bins


def plan(rng):
    """Symbols of the test, with reset points and parameter corners."""
    base = {"exp": 0, "scale": 0, "gain": 1.0, "shift": 0, "reset": 0, "reset_after": 0,
            "cp_count": 177, "tps_count": 68, "echo": 0.0}
    # The carrier offset is held over consecutive symbols, as a real one is,
    # so that the differential search sees it in both symbols.
    rows = [
        dict(mode=0, win=100, true_phase=0),
        dict(mode=0, win=101, true_phase=1),
        dict(mode=0, win=98, true_phase=2, desc_phase=3, shift=3),
        dict(mode=0, win=98, true_phase=3, shift=3),
        dict(mode=1, win=200, true_phase=0, shift=-5),
        dict(mode=1, win=202, true_phase=1, shift=-5),
        dict(mode=1, win=202, true_phase=2, gain=20.0),
        dict(mode=1, win=203, true_phase=3, exp=20, scale=5, level=0),
        dict(mode=1, win=203, true_phase=0, exp=-20, scale=-12, level=0),
        dict(mode=1, win=8190, true_phase=1, reset=2, reset_after=rng.randrange(100, 6700)),
        dict(mode=1, win=8191, true_phase=2),
        dict(mode=1, win=1, true_phase=3, reset=1, reset_after=rng.randrange(50, 6000)),
        dict(mode=1, win=1, true_phase=0, shift=8),
        dict(mode=1, win=4, true_phase=1, shift=8),
        dict(mode=0, win=7, true_phase=2, shift=-8),
        dict(mode=0, win=5, true_phase=3, shift=-8),
        dict(mode=1, win=5, true_phase=0, cp_count=121, tps_count=40),
        dict(mode=1, win=6, true_phase=1, cp_count=121, tps_count=40, shift=2),
        dict(mode=1, win=6, true_phase=2, cp_count=121, tps_count=40, shift=2),
        dict(mode=0, win=9, true_phase=3, echo=0.8),
        dict(mode=0, win=9, true_phase=0, echo=0.8),
        dict(mode=1, win=9, true_phase=1, echo=0.7),
    ]
    jobs = []
    for row in rows:
        job = dict(base, **row)
        if job["exp"] == 0 and job["scale"] == 0:
            job["exp"] = rng.randrange(-10, 6)
            job["scale"] = rng.randrange(-2, 3) - job["exp"]
        job.setdefault("level", job["exp"] + job["scale"])
        job.setdefault("desc_phase", job["true_phase"])
        job["ext_phase"] = job["true_phase"]
        job["cpe"] = rng.randrange(65536)
        job["set"] = rng.randrange(2)
        jobs.append(job)
    return jobs


def main():
    out = Path(sys.argv[1])
    rng = random.Random(int(sys.argv[2]))
    out.mkdir(parents=True, exist_ok=True)
    cp, tps = read_positions()
    assert len(cp) == 177 and len(tps) == 68
    signs = [rng.randrange(2) for _ in range(32 * 214)]
    (out / "cp_table.hex").write_text("".join(f"{x:04x}\n" for x in cp))
    (out / "tps_table.hex").write_text("".join(f"{x:04x}\n" for x in tps))
    words = [sum(signs[32 * w + b] << b for b in range(32)) for w in range(214)]
    (out / "sign_table.hex").write_text("".join(f"{w:08x}\n" for w in words))

    model = PilotModel(cp, tps, signs)
    jobs = plan(rng)
    header = [str(len(jobs))]
    tps_bit = 1
    for index, job in enumerate(jobs):
        tps_bit = tps_bit if rng.random() < 0.7 else -tps_bit
        bins = spectrum(rng, job, cp, tps, signs, tps_bit)
        (out / f"spec_{index}.hex").write_text(
            "".join(f"{(im & 0x3FFFF) << 18 | (re & 0x3FFFF):09x}\n" for re, im in bins))
        header.append(" ".join(str(job[key]) for key in (
            "mode", "exp", "scale", "set", "win", "desc_phase", "ext_phase", "cpe", "reset",
            "reset_after", "cp_count", "tps_count")))

        lines = []
        if job["reset"] == 1:
            model.reset()
        else:
            meas = model.measure(job, bins)
            lines.append(" ".join(str(v) for v in (
                meas["energy"] + [meas["best"], meas["mismatch"]] + meas["cpe"] + meas["slope"]
                + [meas["tps"], meas["quality"], meas["prev_valid"]] + meas["cfo"]
                + [meas["power"], meas["votes"], meas["pilots"], meas["votes_valid"]]
                + meas["coherent"])))
            data, pilots, saturated, grid_saturated = model.extract(job, bins)
            lines.append(f"{len(data)} {len(pilots)} {saturated} {grid_saturated}")
            lines += [f"{re} {im}" for re, im in data]
            lines += [" ".join(str(v) for v in pilot) for pilot in pilots]
            if job["reset"] == 2:
                model.reset()
        (out / f"expect_{index}.txt").write_text("\n".join(lines) + "\n")
    (out / "jobs.txt").write_text("\n".join(header) + "\n")


if __name__ == "__main__":
    main()
