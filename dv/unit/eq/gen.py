#!/usr/bin/env python3
"""Vectors for tb_eq: random channels and carriers per job, expected outputs from eq_model."""
import os
import sys

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import eq_model  # noqa: E402

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
MANT_MAX = (1 << 17) - 1

# Unit-power constellations (QPSK, 16-QAM, 64-QAM)
AXIS = {
    0: np.array([-1, 1]) / np.sqrt(2),
    1: np.array([-3, -1, 1, 3]) / np.sqrt(10),
    2: np.array([-7, -5, -3, -1, 1, 3, 5, 7]) / np.sqrt(42),
}

# mode, phase, constellation, final (2 for a trial pass), avg_shift, noise_clear, frame_sync, snr per branch,
# gain per branch, special carriers, ready and valid percentages, and the output beat
# after which the job is cut by a reset and run again (0 for none), and the estimate
# exponent per branch (None for a random one from -5 to 2). Without an SNR the
# received carrier is exactly the rounded product of the channel and the decided level.
# The job after it keeps the noise term below one carrier's worth, so a zero channel
# would read a positive reliability without its own rule.
JOBS = {
    1: [
        (0, 0, 2, 1, 4, 1, 0, (25,), (1.0,), False, 100, 100, 0, None),
        (0, 1, 2, 0, 4, 0, 0, (25,), (1.0,), False, 60, 90, 0, None),
        (0, 1, 2, 1, 4, 0, 1, (25,), (1.0,), False, 40, 70, 0, None),
        (0, 2, 1, 1, 0, 0, 1, (10,), (0.5,), True, 75, 100, 0, None),
        (0, 3, 0, 1, 2, 0, 0, (18,), (2.0,), True, 20, 50, 0, None),
        (1, 0, 3, 1, 4, 1, 1, (30,), (1.0,), False, 70, 95, 0, None),
        (0, 1, 2, 1, 15, 0, 0, (45,), (3.5,), True, 90, 60, 0, None),
        (0, 2, 2, 1, 4, 0, 1, (20,), (1.0,), False, 50, 80, 700, None),
        (0, 3, 2, 1, 4, 0, 0, (20,), (1.0,), False, 100, 100, 0, None),
        (0, 0, 1, 1, 4, 1, 0, None, (1.0,), False, 100, 100, 0, (-2,)),
        (0, 1, 2, 1, 15, 0, 0, (60,), (1.0,), True, 100, 100, 0, None),
        (0, 2, 1, 0, 4, 0, 0, (25,), (1.0,), True, 80, 90, 0, (-19,)),
        (0, 3, 2, 0, 4, 0, 0, (25,), (1.0,), True, 90, 80, 0, (18,)),
        (1, 1, 2, 0, 4, 0, 1, (25,), (1.0,), False, 100, 100, 0, (-4,)),
        (0, 2, 2, 2, 4, 0, 0, (25,), (1.0,), False, 60, 70, 0, None),
        (0, 1, 1, 2, 4, 0, 1, (15,), (1.0,), True, 100, 100, 0, None),
        (0, 1, 2, 1, 4, 0, 0, (25,), (1.0,), False, 100, 100, 0, None),
        (0, 2, 2, 1, 0, 0, 0, (10,), (1.0,), False, 100, 100, 0, None),
        (0, 3, 1, 1, 1, 0, 0, (11,), (1.0,), False, 100, 100, 0, None),
        (0, 0, 0, 1, 0, 0, 0, (2,), (1.0,), False, 100, 100, 0, None),
        (0, 1, 3, 1, 2, 0, 0, (14,), (1.0,), False, 100, 100, 0, None),
    ],
    2: [
        (0, 0, 2, 1, 4, 1, 0, (25, 18), (1.0, 0.7), False, 100, 100, 0, None),
        (0, 1, 2, 0, 4, 0, 0, (25, 18), (1.0, 0.7), False, 50, 80, 0, None),
        (0, 1, 2, 1, 3, 0, 1, (22, 22), (1.0, 1.0), True, 35, 65, 0, None),
        (0, 2, 1, 1, 0, 0, 1, (12, 30), (0.4, 1.5), True, 80, 100, 0, None),
        (1, 3, 2, 1, 4, 1, 0, (28, 20), (1.0, 0.9), False, 70, 90, 0, None),
        (0, 0, 0, 1, 1, 0, 0, (15, -5), (1.0, 0.05), False, 55, 75, 0, None),
        (0, 3, 3, 1, 15, 0, 1, (40, 35), (3.0, 2.0), True, 95, 60, 0, None),
        (0, 0, 2, 0, 4, 0, 0, (20, 20), (1.0, 1.0), False, 60, 60, 300, None),
        (0, 1, 2, 1, 4, 0, 1, (24, 16), (1.0, 0.8), False, 100, 100, 0, None),
        (0, 2, 2, 1, 4, 1, 0, None, (1.0, 0.6), False, 90, 90, 0, (-2, -2)),
        (0, 3, 2, 1, 15, 0, 0, (60, 60), (1.0, 1.0), True, 100, 100, 0, None),
        (0, 0, 2, 0, 4, 0, 0, (25, 20), (1.0, 0.8), True, 85, 95, 0, (-18, 19)),
        (0, 1, 1, 0, 4, 0, 1, (25, 25), (1.0, 1.0), False, 100, 100, 0, (-4, 1)),
        (0, 3, 2, 2, 4, 0, 0, (22, 18), (1.0, 0.7), True, 70, 80, 0, None),
        (0, 0, 2, 1, 4, 0, 0, (25, 20), (1.0, 0.8), False, 100, 100, 0, None),
        (0, 2, 2, 1, 0, 0, 0, (10, 8), (1.0, 1.0), False, 100, 100, 0, None),
        (0, 3, 1, 1, 1, 0, 0, (9, 12), (1.0, 1.0), False, 100, 100, 0, None),
    ],
}


def check_noise_correction():
    """The generated correction rows against the model's own integration."""
    text = open(os.path.join(ROOT, "rtl", "eq", "vb_eq_tables_pkg.sv")).read()
    for code, name in ((0, "QPSK"), (1, "QAM16"), (2, "QAM64")):
        body = text[text.index(f"NOISE_CORR_{name}["):]
        body = body[body.index("{") + 1:body.index("}")]
        values = [int(word.split("'d")[1]) for word in body.replace(",", " ").split()]
        if values != eq_model.NOISE_CORR[code]:
            wrong = [i for i, (a, b) in enumerate(zip(values, eq_model.NOISE_CORR[code])) if a != b]
            sys.exit(f"gen.py: NOISE_CORR_{name} has {len(values)} entries and differs from the "
                     f"model at {wrong[:8]}")


def read_tables():
    cps, tpss = [], []
    with open(os.path.join(ROOT, "dv", "tests", "cases", "dvbt_positions.txt")) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) == 2 and fields[0] == "cp":
                cps.append(int(fields[1]))
            elif len(fields) == 2 and fields[0] == "tps":
                tpss.append(int(fields[1]))
    return cps, tpss


def channel(rng, count, size, gain):
    taps = rng.integers(1, 5)
    delays = rng.integers(0, size // 16, taps)
    amps = (rng.normal(size=taps) + 1j * rng.normal(size=taps)) / np.sqrt(2 * taps)
    k = np.arange(count)
    response = np.zeros(count, dtype=complex)
    for delay, amp in zip(delays, amps):
        response += amp * np.exp(-2j * np.pi * k * delay / size)
    return gain * 8192 * response


def to_int(values):
    re = np.clip(np.round(values.real), -MANT_MAX, MANT_MAX).astype(int)
    im = np.clip(np.round(values.imag), -MANT_MAX, MANT_MAX).astype(int)
    return list(zip(re.tolist(), im.tolist()))


def to_memory(value, exponent):
    """Carrier-scale estimate as the transform memory holds it for an exponent."""
    return tuple(max(-MANT_MAX, min(MANT_MAX, round(part * 2.0**-exponent))) for part in value)


def make_job(rng, spec, branches):
    (mode, phase, constellation, final, avg_shift, noise_clear, frame_sync, snrs, gains,
     special, ready_pct, valid_pct, reset_after, exponents) = spec
    count = eq_model.CARRIERS[mode]
    size = 8192 if mode == 1 else 2048
    axis = AXIS[eq_model.constellation_of(constellation)]
    x = rng.choice(axis, count) + 1j * rng.choice(axis, count)
    job = {"mode": mode, "phase": phase, "constellation": constellation, "final": final,
           "avg_shift": avg_shift, "noise_clear": noise_clear, "frame_sync": frame_sync,
           "tag": int(rng.integers(0, 1 << 16)), "sym_in_frame": int(rng.integers(0, 68)),
           "frame_cnt": int(rng.integers(0, 256)),
           "h_set": int(rng.integers(0, 1 << branches)),
           "ready_pct": ready_pct, "valid_pct": valid_pct, "reset_after": reset_after,
           "h": [], "y": [], "est_exp": []}
    for branch in range(branches):
        exponent = int(rng.integers(-5, 3)) if exponents is None else exponents[branch]
        job["est_exp"].append(exponent)
    if snrs is None:
        levels = eq_model.LEVELS[eq_model.constellation_of(constellation)][0]
        axis_int = np.array([-v for v in levels] + list(levels))
        x_re = rng.choice(axis_int, count).tolist()
        x_im = rng.choice(axis_int, count).tolist()
        for branch in range(branches):
            h = to_int(channel(rng, count, size, gains[branch]))
            y = [(((hr * xr - hi * xi) + 256) >> 9, ((hr * xi + hi * xr) + 256) >> 9)
                 for (hr, hi), xr, xi in zip(h, x_re, x_im)]
            job["h"].append(h)
            job["y"].append(y)
        for branch in range(branches):
            job["h"][branch] = [to_memory(value, job["est_exp"][branch])
                                for value in job["h"][branch]]
        return job
    for branch in range(branches):
        h = channel(rng, count, size, gains[branch])
        sigma = 8192 * 10 ** (-snrs[branch] / 20) / np.sqrt(2)
        noise = sigma * (rng.normal(size=count) + 1j * rng.normal(size=count))
        y = h * x + noise
        job["h"].append(to_int(h))
        job["y"].append(to_int(y))
    for branch in range(branches):
        job["h"][branch] = [to_memory(value, job["est_exp"][branch]) for value in job["h"][branch]]
    if special:
        picks = rng.choice(count, 40, replace=False)
        for index, k in enumerate(picks.tolist()):
            case = index % 5
            for branch in range(branches):
                if case == 0:
                    job["h"][branch][k] = (0, 0)
                elif case == 1:
                    job["h"][branch][k] = (1, -1)
                elif case == 2:
                    job["h"][branch][k] = (MANT_MAX, -MANT_MAX)
                    job["y"][branch][k] = (-MANT_MAX, MANT_MAX)
                elif case == 3:
                    job["y"][branch][k] = (MANT_MAX, MANT_MAX)
                else:
                    job["h"][branch][k] = (-(1 << 17), 3)
    return job


def main():
    out, seed = sys.argv[1], int(sys.argv[2])
    rng = np.random.default_rng(seed)
    check_noise_correction()
    cps, tpss = read_tables()
    with open(os.path.join(out, "tables.txt"), "w") as handle:
        handle.write(f"{len(cps)} {len(tpss)}\n")
        handle.write(" ".join(str(v) for v in cps + tpss) + "\n")

    # Reciprocal over every normalized mantissa
    with open(os.path.join(out, "recip_expect.txt"), "w") as handle:
        for mantissa in range(1 << 15, 1 << 16):
            handle.write(f"{eq_model.recip(mantissa)}\n")

    for branches, specs in JOBS.items():
        model = eq_model.EqModel(branches)
        jobs_path = os.path.join(out, f"jobs_nb{branches}.txt")
        expect_path = os.path.join(out, f"expect_nb{branches}.txt")
        with open(jobs_path, "w") as jobs_file, open(expect_path, "w") as expect_file:
            jobs_file.write(f"{len(specs)}\n")
            for spec in specs:
                job = make_job(rng, spec, branches)
                kinds = eq_model.carrier_kinds(job["mode"], job["phase"], cps, tpss)
                if job["reset_after"]:
                    model = eq_model.EqModel(branches)
                outputs, mer = model.symbol(job, kinds)
                dec_err = model.dec_err
                fields = ["mode", "phase", "constellation", "final", "avg_shift", "noise_clear",
                          "tag", "frame_sync", "sym_in_frame", "frame_cnt", "h_set",
                          "ready_pct", "valid_pct", "reset_after"]
                jobs_file.write(" ".join([str(job[f]) for f in fields]
                                         + [str(e) for e in job["est_exp"]]) + "\n")
                for k in range(eq_model.CARRIERS[job["mode"]]):
                    values = []
                    for branch in range(branches):
                        values += [eq_model.bin_of(job["mode"], k), *job["h"][branch][k],
                                   *job["y"][branch][k]]
                    jobs_file.write(" ".join(str(v) for v in values) + "\n")
                noise = " ".join(str(v) for v in model.noise)
                expect_file.write(f"{len(outputs)} {-1 if mer is None else mer} "
                                  f"{int(model.noise_valid)} {dec_err} {noise}\n")
                for output in outputs:
                    tdata, carrier, last = output[:3]
                    line = f"{tdata} {carrier} {last}"
                    if job["final"] == 0:
                        kind, ys, hs = output[3:]
                        line += f" {kind}"
                        for y, h in zip(ys, hs):
                            line += f" {y[0]} {y[1]} {h[0]} {h[1]}"
                    expect_file.write(line + "\n")


if __name__ == "__main__":
    main()
