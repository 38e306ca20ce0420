#!/usr/bin/env python3
"""Carrier-map vectors computed directly from the carrier numbering rules."""
import random
import sys
from pathlib import Path

POSITIONS = Path(__file__).resolve().parents[3] / "dv/tests/cases/dvbt_positions.txt"
MODES = {0: (1705, 2048), 1: (6817, 8192)}
KIND_DATA, KIND_SP, KIND_CP, KIND_TPS = 0, 1, 2, 3


def read_positions():
    cp, tps = [], []
    for line in POSITIONS.read_text(encoding="ascii").splitlines():
        line = line.split("#")[0].split()
        if not line:
            continue
        (cp if line[0] == "cp" else tps).append(int(line[1]))
    return cp, tps


def walk(mode, phase, cp, tps, grid_only):
    carriers, points = MODES[mode]
    cp_set, tps_set = set(cp), set(tps)
    rows = []
    for k in range(0, carriers, 3 if grid_only else 1):
        scattered = k % 12 == 3 * phase
        if k in cp_set:
            kind = KIND_CP
        elif k in tps_set:
            kind = KIND_TPS
        elif scattered:
            kind = KIND_SP
        else:
            kind = KIND_DATA
        fft_bin = (k - (carriers - 1) // 2) % points
        rows.append((k, kind, int(scattered), k // 3, int(k % 3 == 0), fft_bin,
                     int(k == carriers - 1)))
    return rows


def main():
    out = Path(sys.argv[1])
    rng = random.Random(int(sys.argv[2]))
    out.mkdir(parents=True, exist_ok=True)
    cp, tps = read_positions()
    assert len(cp) == 177 and len(tps) == 68
    (out / "cp_table.hex").write_text("".join(f"{x:04x}\n" for x in cp))
    (out / "tps_table.hex").write_text("".join(f"{x:04x}\n" for x in tps))

    # mode, phase, cp count, tps count, carriers accepted before a reset (0: none), grid walk
    jobs = [(mode, phase, 177, 68, 0, 0) for mode in (0, 1) for phase in range(4)]
    jobs.append((1, rng.randrange(4), rng.randrange(1, 177), rng.randrange(1, 68), 0, 0))
    jobs.append((0, rng.randrange(4), 0, 0, 0, 0))
    jobs.append((1, 2, 177, 68, rng.randrange(100, 6000), 0))
    jobs.append((1, 2, 177, 68, 0, 0))
    jobs += [(mode, phase, 177, 68, 0, 1) for mode in (0, 1) for phase in range(4)]
    jobs.append((1, rng.randrange(4), rng.randrange(1, 177), rng.randrange(1, 68), 0, 1))
    jobs.append((1, 1, 177, 68, rng.randrange(100, 2000), 1))

    lines = [f"{len(jobs)}"]
    for mode, phase, cp_count, tps_count, reset_after, grid_only in jobs:
        rows = walk(mode, phase, cp[:cp_count], tps[:tps_count], grid_only)
        lines.append(f"{mode} {phase} {cp_count} {tps_count} {reset_after} {grid_only} {len(rows)}")
        lines += [" ".join(str(v) for v in row) for row in rows]
    (out / "cmap_expected.txt").write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
