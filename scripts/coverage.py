"""Merge the coverage data of the tests and report line and branch coverage per unit."""

import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
TARGET = 90.0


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


# Lines (DA) and branches (BRDA) per source file, summed over every record of the file
def read_info(path):
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    source = None
    for line in path.read_text().splitlines():
        if line.startswith("SF:"):
            source = line[3:]
        elif line.startswith("DA:"):
            number, count = line[3:].split(",")[:2]
            lines[source][number] = lines[source].get(number, 0) + int(count)
        elif line.startswith("BRDA:"):
            number, block, branch, count = line[5:].split(",")
            key = (number, block, branch)
            hits = 0 if count == "-" else int(count)
            branches[source][key] = branches[source].get(key, 0) + hits
    return lines, branches


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    build = Path(sys.argv[1])
    tests = sys.argv[2:]
    failed = []

    # Every test must have passed and left its data
    data = []
    for test in tests:
        result = build / "results" / test
        status = result.read_text().strip() if result.is_file() else "missing"
        dat = build / "tests" / test / "coverage.dat"
        if status != "0":
            failed.append(f"{test} did not pass (result {status})")
        elif not dat.is_file():
            failed.append(f"{test} passed but left no coverage.dat")
        else:
            data.append(str(dat))
    if not data:
        sys.exit("coverage: no coverage data at all")

    merged = build / "merged.dat"
    info = build / "merged.info"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + data, check=True)
    subprocess.run(["verilator_coverage", "--write-info", str(info), str(merged)], check=True)
    subprocess.run(["verilator_coverage", "--annotate", str(build / "annotated"), str(merged)],
                   check=True, stdout=subprocess.DEVNULL)

    excluded = read_exclusions()
    lines, branches = read_info(info)
    units = defaultdict(lambda: [0, 0, 0, 0])
    for source in sorted(set(lines) | set(branches)):
        relative = Path(source)
        if relative.is_absolute():
            if not relative.is_relative_to(ROOT):
                continue
            relative = relative.relative_to(ROOT)
        if relative.parts[0] != "rtl" or str(relative) in excluded:
            continue
        unit = relative.parts[1]
        counts = units[unit]
        counts[0] += sum(1 for hits in lines[source].values() if hits > 0)
        counts[1] += len(lines[source])
        counts[2] += sum(1 for hits in branches[source].values() if hits > 0)
        counts[3] += len(branches[source])

    print(f"coverage of {len(data)} tests against the requirements' {TARGET:.0f}%")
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
    print(f"{'all':<8} {total[0]:>6}/{total[1]:<6} {percent(total[0], total[1]):>7.1f} "
          f"{total[2]:>6}/{total[3]:<6} {percent(total[2], total[3]):>8.1f}")
    for path, reason in excluded.items():
        print(f"excluded {path}: {reason}")
    print(f"annotated sources in {build / 'annotated'}")

    for reason in failed:
        print(f"COVERAGE FAIL: {reason}")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
