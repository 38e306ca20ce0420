"""Judge line and branch coverage per unit and the test plan's cover points from one test run."""

import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
TARGET = 90.0
COVER_FILE = ROOT / "dv" / "top" / "vb_cover.sv"


def read_exclusions():
    excluded = {}
    for line in (ROOT / "dv" / "coverage_exclude.txt").read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        path, _, reason = line.partition(" ")
        if not reason.strip():
            sys.exit(f"coverage: exclusion of {path} has no reason")
        if not (ROOT / path).is_file():
            sys.exit(f"coverage: excluded file {path} does not exist")
        excluded[path] = reason.strip()
    return excluded


# Coverage points of a merged data file, each as its fields and its count
def read_points(path):
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    points = []
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if line.startswith("#") or not line.strip():
            continue
        match = pattern.match(line)
        if not match:
            sys.exit(f"coverage: cannot read line {number} of {path}")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        points.append((fields, int(match.group(2))))
    return points


# Lines and branches per source file. A line point names the lines of its block (S, as
# "409-411"), and a branch point is one arm of an if, case or conditional. A module built with
# other parameters (the two-branch vb_top) has its own copy of every point, and the copies of
# a point are summed, so a line or branch counts once, however many builds hold it.
def read_blocks(points):
    lines = defaultdict(lambda: defaultdict(int))
    arms = defaultdict(lambda: defaultdict(int))
    for fields, count in points:
        kind = fields.get("t")
        if kind == "line":
            for span in fields.get("S", fields["l"]).split(","):
                first, _, last = span.partition("-")
                for line in range(int(first), int(last or first) + 1):
                    lines[fields["f"]][line] += count
        elif kind == "branch":
            arms[fields["f"]][(fields["l"], fields.get("n", ""), fields.get("o", ""))] += count
        elif kind != "user":
            sys.exit(f"coverage: unknown point type {kind} in {fields.get('f')}")
    branches = {source: list(keys.values()) for source, keys in arms.items()}
    return lines, branches


# Hits of every cover property of the plan's file, summed over its instances
def read_covers(points):
    hits = defaultdict(int)
    for fields, count in points:
        if fields.get("t") == "user" and Path(fields.get("f", "")).name == COVER_FILE.name:
            hits[fields["o"]] += count
    return hits


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    build = Path(sys.argv[1])
    known_miss = sys.argv[2].split()
    tests = sys.argv[3:]
    failed = []

    # Data of every test that passed; a failed run is the test check's to report
    data = []
    left_out = []
    for test in tests:
        result = build / "results" / test
        status = result.read_text().strip() if result.is_file() else "missing"
        dat = build / "tests" / test / "coverage.dat"
        if status != "0":
            left_out.append(f"{test} (result {status})")
        elif not dat.is_file():
            failed.append(f"{test} passed but left no coverage.dat (not an instrumented build?)")
        else:
            data.append(str(dat))
    if not data:
        sys.exit("coverage: no coverage data at all")

    merged = build / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + data, check=True)
    subprocess.run(["verilator_coverage", "--annotate", str(build / "annotated"), str(merged)],
                   check=True, stdout=subprocess.DEVNULL)

    # Lines and branches per unit
    excluded = read_exclusions()
    points = read_points(merged)
    lines, branches = read_blocks(points)
    units = defaultdict(lambda: [0, 0, 0, 0])
    for source in sorted(set(lines) | set(branches)):
        relative = Path(source)
        if relative.is_absolute():
            if not relative.is_relative_to(ROOT):
                continue
            relative = relative.relative_to(ROOT)
        if relative.parts[0] != "rtl" or str(relative) in excluded:
            continue
        counts = units[relative.parts[1]]
        counts[0] += sum(1 for hits in lines.get(source, {}).values() if hits > 0)
        counts[1] += len(lines.get(source, {}))
        counts[2] += sum(1 for hits in branches.get(source, []) if hits > 0)
        counts[3] += len(branches.get(source, []))
    if not units:
        sys.exit("coverage: no RTL source in the coverage data")

    print(f"coverage of {len(data)} tests against the requirements' {TARGET:.0f}%")
    if left_out:
        print(f"left out, because they did not pass: {', '.join(left_out)}")
    print(f"{'unit':<8} {'lines':>13} {'line %':>7} {'branches':>13} {'branch %':>8}")
    total = [0, 0, 0, 0]
    for unit in sorted(units):
        counts = units[unit]
        line_percent = percent(counts[0], counts[1])
        branch_percent = percent(counts[2], counts[3])
        mark = ""
        if line_percent < TARGET or branch_percent < TARGET:
            mark = "  below target"
            failed.append(f"{unit} at {line_percent:.1f}% of lines, {branch_percent:.1f}% of branches")
        print(f"{unit:<8} {counts[0]:>6}/{counts[1]:<6} {line_percent:>7.1f} "
              f"{counts[2]:>6}/{counts[3]:<6} {branch_percent:>8.1f}{mark}")
        total = [a + b for a, b in zip(total, counts)]
    line_percent = percent(total[0], total[1])
    branch_percent = percent(total[2], total[3])
    print(f"{'all':<8} {total[0]:>6}/{total[1]:<6} {line_percent:>7.1f} "
          f"{total[2]:>6}/{total[3]:<6} {branch_percent:>8.1f}")
    if line_percent < TARGET or branch_percent < TARGET:
        failed.append(f"the RTL at {line_percent:.1f}% of lines, {branch_percent:.1f}% of branches")
    for path, reason in excluded.items():
        print(f"excluded {path}: {reason}")
    print(f"annotated sources in {build / 'annotated'}")

    # Cover points of the plan, each named in the cover file and hit at least once
    planned = re.findall(r"^\s*(cover_\w+)\s*:", COVER_FILE.read_text(), re.MULTILINE)
    hits = read_covers(points)
    for name in known_miss:
        if name not in planned:
            failed.append(f"known miss {name} is not a cover point")
    missed = 0
    print(f"cover points of {COVER_FILE.relative_to(ROOT)}:")
    for name in planned:
        if name not in hits:
            print(f"  {name:<36} no data")
            failed.append(f"cover point {name} is missing from the coverage data")
        elif hits[name] > 0:
            note = "  (listed as a known miss)" if name in known_miss else ""
            print(f"  {name:<36} {hits[name]:>10}{note}")
        elif name in known_miss:
            print(f"  {name:<36} {0:>10}  KNOWN MISS (dv/known_fail.mk)")
        else:
            print(f"  {name:<36} {0:>10}  MISSED")
            missed += 1
            failed.append(f"cover point {name} never hit")
    print(f"cover points: {len(planned)} planned, "
          f"{sum(1 for name in planned if hits.get(name, 0) > 0)} hit, "
          f"{sum(1 for name in planned if hits.get(name, 0) == 0 and name in known_miss)} known misses, "
          f"{missed} missed")

    for reason in failed:
        print(f"COVERAGE FAIL: {reason}")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
