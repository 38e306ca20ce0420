#!/usr/bin/env python3
"""Compare the writes in dd_out.txt with dd_model: check.py OUTDIR SEED."""
import collections
import os
import sys

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import dd_model  # noqa: E402

BRANCHES = 2
WRITE_FIELDS = 3 + 2 * dd_model.LANES
SHOWN = 10


class DumpError(Exception):
    pass


def read_signs(path):
    with open(path) as handle:
        words = [int(line) for line in handle if line.strip()]
    if len(words) != dd_model.SIGN_WORDS:
        raise DumpError(f"{path}: {len(words)} sign words, not {dd_model.SIGN_WORDS}")
    return words


def read_jobs(path):
    jobs = []
    with open(path) as handle:
        lines = [line.split() for line in handle if line.strip()]
    position = 0
    while position < len(lines):
        head = lines[position]
        if head[0] != "job" or len(head) != 9:
            raise DumpError(f"{path}: line {position + 1} is not a job line")
        mode, code, rel_min, set0, set1, gap, busy, reset = (int(v) for v in head[1:])
        count = dd_model.CARRIERS[mode]
        carriers = []
        for line in lines[position + 1:position + 1 + count]:
            values = [int(v) for v in line]
            if len(values) != 4 + 4 * BRANCHES:
                raise DumpError(f"{path}: carrier line with {len(values)} fields")
            kind, dec_i, dec_q, rel = values[:4]
            ys = [tuple(values[4 + 4 * b:6 + 4 * b]) for b in range(BRANCHES)]
            hs = [tuple(values[6 + 4 * b:8 + 4 * b]) for b in range(BRANCHES)]
            carriers.append((kind, dec_i, dec_q, rel, ys, hs))
        if len(carriers) != count:
            raise DumpError(f"{path}: job {len(jobs)} has {len(carriers)} carriers, not {count}")
        jobs.append({"mode": mode, "code": code, "rel_min": rel_min, "sets": [set0, set1],
                     "gap": gap, "busy": busy, "reset": reset, "carriers": carriers})
        position += 1 + count
    return jobs


def read_dump(path):
    """Blocks of the dump as {job: (cycles, [[(set, group, values)] per branch], lines)}."""
    if not os.path.exists(path):
        raise DumpError(f"{path} missing")
    blocks = {}
    current = None
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            try:
                if fields[0] == "job":
                    if len(fields) != 3:
                        raise ValueError
                    job = int(fields[1])
                    if job in blocks:
                        raise DumpError(f"{path}: job {job} dumped twice")
                    current = [[] for _ in range(BRANCHES)]
                    order = []
                    blocks[job] = (int(fields[2]), current, order)
                    continue
                values = [int(v) for v in fields]
            except ValueError:
                raise DumpError(f"{path}: line {number} not parsed: {line.rstrip()}") from None
            if current is None or len(values) != WRITE_FIELDS or not 0 <= values[0] < BRANCHES:
                raise DumpError(f"{path}: line {number} not parsed: {line.rstrip()}")
            current[values[0]].append((values[1], values[2], values[3:]))
            order.append((values[0], values[2]))
    return blocks


def check_pairing(index, order):
    """Both branches write in the same cycle, dumped as branch 0 then branch 1."""
    for position in range(0, len(order), BRANCHES):
        pair = order[position:position + BRANCHES]
        if [branch for branch, _ in pair] != list(range(BRANCHES)) or \
                len({group for _, group in pair}) != 1:
            return [f"job {index}: dump lines {position} on are not one write per branch "
                    f"of one group: {pair}"]
    return []


def compare(index, expected, seen):
    errors = []
    for branch in range(BRANCHES):
        want, got = expected[branch], seen[branch]
        if len(got) != len(want):
            errors.append(f"job {index} branch {branch}: {len(got)} writes, expected {len(want)}")
        for step, (w, g) in enumerate(zip(want, got)):
            if w[0] != g[0] or w[1] != g[1] or list(w[2]) != list(g[2]):
                errors.append(f"job {index} branch {branch} write {step}: expected set {w[0]} "
                              f"group {w[1]} {list(w[2])}, seen set {g[0]} group {g[1]} "
                              f"{list(g[2])}")
    return errors


def coverage(stats, codes):
    """Stimulus bins the completed jobs must reach, so that a weak case set fails."""
    wanted = [("pilot", 1), ("pilot", -1), ("kept H1", dd_model.KIND_DATA),
              ("kept H1", dd_model.KIND_TPS), "kept H1 at -2^17", "saturated",
              "rel at REL_MIN", "rel at REL_MIN - 1"]
    for code in sorted(codes):
        wanted += [("pair", code, pair) for pair in dd_model.RECIP[code]]
    holes = [f"coverage: no carrier reached {bin_name}" for bin_name in wanted
             if not stats[bin_name]]
    print(f"coverage: {len(wanted) - len(holes)} of {len(wanted)} bins hit, "
          f"{stats['saturated']} saturated LS parts, "
          f"{stats['rel at REL_MIN']} data carriers at REL_MIN")
    return holes


def main():
    out = sys.argv[1]
    try:
        errors = dd_model.self_check()
        signs = read_signs(os.path.join(out, "dd_signs.txt"))
        jobs = read_jobs(os.path.join(out, "dd_jobs.txt"))
        blocks = read_dump(os.path.join(out, "dd_out.txt"))
    except (DumpError, OSError, ValueError, KeyError) as error:
        print(f"FAIL: {error}")
        return 1

    completed = [index for index, job in enumerate(jobs) if not job["reset"]]
    if sorted(blocks) != completed:
        errors.append(f"dumped jobs {sorted(blocks)}, expected the completed jobs {completed}")
    writes = 0
    stats = collections.Counter()
    for index in completed:
        if index not in blocks:
            continue
        cycles, seen, order = blocks[index]
        errors += check_pairing(index, order)
        try:
            expected = dd_model.run_job(jobs[index], signs, stats)
        except AssertionError as error:
            print(f"FAIL: dd_model invariant broken in job {index}: {error}")
            return 1
        job_errors = compare(index, expected, seen)
        errors += job_errors
        writes += sum(len(branch) for branch in seen)
        mode = "8K" if jobs[index]["mode"] else "2K"
        print(f"job {index}: {mode} constellation {jobs[index]['code']} "
              f"REL_MIN {jobs[index]['rel_min']}, {cycles} cycles, "
              f"{len(job_errors)} differences")

    errors += coverage(stats, {jobs[index]["code"] for index in completed})
    if errors:
        print(f"FAIL: {len(errors)} differences or coverage holes")
        for error in errors[:SHOWN]:
            print(f"  {error}")
        return 1
    print(f"dd check: {len(completed)} jobs and {writes} writes match dd_model, "
          f"{len(jobs) - len(completed)} jobs reset")
    return 0


if __name__ == "__main__":
    sys.exit(main())
