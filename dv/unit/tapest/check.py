#!/usr/bin/env python3
"""Compare the tb_tapest dump with the model, line by line and bit for bit."""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
import tapest_model as tm  # noqa: E402


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: check.py OUTDIR SEED")
    outdir = Path(sys.argv[1])
    dump = outdir / "result.txt"
    if not dump.is_file():
        print(f"check.py: no dump {dump}")
        return 1
    expected, _ = tm.expected_lines(tm.read_cases(outdir / "cases.txt"))

    seen = []
    for number, line in enumerate(dump.read_text().splitlines(), 1):
        words = line.split()
        if not words or words[0] == "cycles":
            continue
        if words[0] not in ("case", "iter", "search", "rs", "list", "tap", "rv", "w", "t", "snap",
                            "snapdone"):
            print(f"check.py: unparsed line {number}: {line}")
            return 1
        if words[0] != "case" and not all(w.lstrip("-").isdigit() for w in words[1:]):
            print(f"check.py: unparsed line {number}: {line}")
            return 1
        seen.append(" ".join(words))

    mismatches = 0
    case = "?"
    for index in range(max(len(expected), len(seen))):
        want = expected[index] if index < len(expected) else "<end of dump expected>"
        got = seen[index] if index < len(seen) else "<missing>"
        if want.startswith("case "):
            case = want[5:]
        if want != got:
            mismatches += 1
            if mismatches <= 20:
                print(f"check.py: case {case}, line {index + 1}: expected '{want}', dump '{got}'")
            if want.split()[0] != got.split()[0]:
                print("check.py: dump out of step with the model, stopping the comparison")
                break

    cases = sum(1 for line in expected if line.startswith("case "))
    if mismatches:
        print(f"check.py: FAILED, {mismatches} mismatches")
        return 1
    print(f"check.py: {cases} cases, {len(expected)} lines equal to the model")
    return 0


if __name__ == "__main__":
    sys.exit(main())
