#!/usr/bin/env python3
"""Jobs for tb_dd: gen.py OUTDIR SEED writes dd_signs.txt and dd_jobs.txt."""
import os
import random
import sys

sys.dont_write_bytecode = True
HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "..", "py"))
import dd_model  # noqa: E402
import dvbt  # noqa: E402

BRANCHES = 2
UNIT = 8192
OUTPUT_UNIT = 512
PILOT_LEVEL = UNIT * 4 // 3
EXTREMES = (dd_model.MIN18, -dd_model.MAX18, dd_model.MAX18, 0, -1, 1)

# mode, constellation code, layout, inputs, wrong-decision share, GAP, BUSY, reset point.
# Layout "dvbt" places the pilots and TPS carriers of a real symbol, "random" draws
# every kind anywhere. Inputs "channel" are received points through a random channel,
# "extreme" mixes in full-scale and saturating values. A reset point cuts the job after
# one carrier ("first"), a random count ("mid"), all but the last ("late") or all
# carriers ("all"), when only guard groups are left to write.
PLAN = [
    (0, 0, "dvbt", "channel", 0.05, 0, 0, None),
    (1, 1, "dvbt", "channel", 0.1, 20, 25, None),
    (0, 2, "dvbt", "channel", 0.2, 50, 40, None),
    (1, 3, "dvbt", "extreme", 0.3, 10, 25, None),
    (0, 1, "random", "extreme", 0.5, 0, 60, None),
    (0, 3, "dvbt", "channel", 0.1, 30, 10, "mid"),
    (0, 2, "random", "extreme", 0.5, 5, 25, None),
    (1, 2, "dvbt", "channel", 0.1, 0, 0, "mid"),
    (0, 0, "random", "extreme", 0.5, 90, 10, None),
    (0, 1, "dvbt", "channel", 0.2, 10, 30, "first"),
    (0, 3, "dvbt", "extreme", 0.2, 0, 50, None),
    (1, 0, "dvbt", "extreme", 0.2, 0, 0, None),
    (0, 2, "dvbt", "channel", 0.3, 20, 20, "late"),
    (0, 1, "random", "channel", 0.3, 0, 25, None),
    (0, 1, "dvbt", "extreme", 0.2, 0, 25, "all"),
    (1, 3, "dvbt", "channel", 0.1, 0, 0, "all"),
]


def clip18(value):
    return max(dd_model.MIN18, min(dd_model.MAX18, int(round(value))))


def layout(rng, mode, kind):
    count = dd_model.CARRIERS[mode]
    if kind == "random":
        return [rng.choices((0, 1, 2, 3), weights=(70, 10, 10, 10))[0] for _ in range(count)]
    continual, tps = dvbt.positions("8k" if mode else "2k")
    symbol = rng.randrange(4)
    kinds = [dd_model.KIND_DATA] * count
    for carrier in range(count):
        if carrier % 12 == 3 * symbol:
            kinds[carrier] = dd_model.KIND_SCATTERED
    for carrier in continual:
        kinds[int(carrier)] = dd_model.KIND_CONTINUAL
    for carrier in tps:
        kinds[int(carrier)] = dd_model.KIND_TPS
    return kinds


def levels(code):
    return [1] + [edge // dd_model.BASE_LEVEL[code] + 1 for edge in dd_model.EDGES[code]]


def random_channel(rng):
    gain = rng.uniform(0.1, 2.5)
    phase = rng.uniform(-1.0, 1.0)
    return complex(gain * UNIT, 0) * complex(1 - phase * phase / 2, phase)


def rel_around(rng, rel_min):
    roll = rng.random()
    if roll < 0.6:
        return max(0, min(255, rel_min + rng.randint(-3, 3)))
    if roll < 0.7:
        return rng.choice((0, 255))
    return rng.randrange(256)


def extreme_pair(rng):
    return (rng.choice(EXTREMES), rng.choice(EXTREMES)) if rng.random() < 0.7 else (
        rng.randint(dd_model.MIN18, dd_model.MAX18), rng.randint(dd_model.MIN18, dd_model.MAX18))


def make_job(rng, signs, mode, code, layout_kind, inputs, wrong, gap, busy, reset):
    count = dd_model.CARRIERS[mode]
    rel_min = rng.choice((0, 255, rng.randrange(1, 255), rng.randrange(1, 255)))
    sets = [rng.randrange(2) for _ in range(BRANCHES)]
    kinds = layout(rng, mode, layout_kind)
    axis = levels(code)
    base = dd_model.BASE_LEVEL[code]
    channels = [random_channel(rng) for _ in range(BRANCHES)]
    noise = rng.choice((0.0, 0.05, 0.3)) * UNIT

    carriers = []
    for carrier in range(count):
        kind = kinds[carrier]
        for branch in range(BRANCHES):
            channels[branch] *= complex(1.0, rng.uniform(-0.01, 0.01))
        if kind == dd_model.KIND_DATA:
            sent = [rng.choice((-1, 1)) * rng.choice(axis) for _ in range(2)]
            decided = list(sent)
            if rng.random() < wrong:
                decided = [rng.choice((-1, 1)) * rng.choice(axis) for _ in range(2)]
            dec_i, dec_q = base * decided[0], base * decided[1]
            rel = rel_around(rng, rel_min)
            point = complex(sent[0], sent[1]) * base * UNIT / OUTPUT_UNIT
        else:
            dec_i, dec_q = rng.randint(-2048, 2047), rng.randint(-2048, 2047)
            rel = rng.randrange(256)
            sign = dd_model.reference_sign(signs, carrier)
            point = complex(sign * PILOT_LEVEL if kind != dd_model.KIND_TPS
                            else rng.choice((-1, 1)) * UNIT, 0)
        ys, hs = [], []
        for branch in range(BRANCHES):
            if inputs == "extreme" and rng.random() < 0.3:
                ys.append(extreme_pair(rng))
                hs.append(extreme_pair(rng))
                continue
            y = channels[branch] * point / UNIT + complex(rng.gauss(0, 1), rng.gauss(0, 1)) * noise
            h = channels[branch] + complex(rng.gauss(0, 1), rng.gauss(0, 1)) * noise / 4
            ys.append((clip18(y.real), clip18(y.imag)))
            hs.append((clip18(h.real), clip18(h.imag)))
        carriers.append((kind, dec_i, dec_q, rel, ys, hs))

    cut = 0
    if reset == "first":
        cut = 1
    elif reset == "late":
        cut = count - 1
    elif reset == "all":
        cut = count
    elif reset == "mid":
        cut = rng.randrange(2, count - 1)
    return {"mode": mode, "code": code, "rel_min": rel_min, "sets": sets, "gap": gap,
            "busy": busy, "reset": cut, "carriers": carriers}


def write_jobs(path, jobs):
    with open(path, "w") as handle:
        for job in jobs:
            handle.write(f"job {job['mode']} {job['code']} {job['rel_min']} {job['sets'][0]} "
                         f"{job['sets'][1]} {job['gap']} {job['busy']} {job['reset']}\n")
            for kind, dec_i, dec_q, rel, ys, hs in job["carriers"]:
                fields = [kind, dec_i, dec_q, rel]
                for branch in range(BRANCHES):
                    fields += [*ys[branch], *hs[branch]]
                handle.write(" ".join(str(value) for value in fields) + "\n")


def main():
    out, seed = sys.argv[1], int(sys.argv[2])
    errors = dd_model.self_check()
    if errors:
        print("gen.py: model self-check failed:", *errors, sep="\n  ")
        return 1
    rng = random.Random(seed)

    # Reference signs of the standard for seed 1, random words otherwise
    if seed == 1:
        bits = dvbt.reference_prbs(32 * dd_model.SIGN_WORDS)
        signs = [sum(int(bits[32 * i + j]) << j for j in range(32))
                 for i in range(dd_model.SIGN_WORDS)]
    else:
        signs = [rng.getrandbits(32) for _ in range(dd_model.SIGN_WORDS)]

    # A reset job is always followed by another job
    plan = list(PLAN)
    rng.shuffle(plan)
    if plan[-1][-1] is not None:
        swap = next(i for i, entry in enumerate(plan) if entry[-1] is None)
        plan[swap], plan[-1] = plan[-1], plan[swap]
    jobs = [make_job(rng, signs, *entry) for entry in plan]
    for job in jobs:
        dd_model.run_job(job, signs)

    os.makedirs(out, exist_ok=True)
    with open(os.path.join(out, "dd_signs.txt"), "w") as handle:
        handle.writelines(f"{word}\n" for word in signs)
    write_jobs(os.path.join(out, "dd_jobs.txt"), jobs)
    resets = sum(1 for job in jobs if job["reset"])
    print(f"gen.py: {len(jobs)} jobs, {resets} with a reset, seed {seed}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
