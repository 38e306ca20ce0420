#!/usr/bin/env python3
"""Print the transform SQNR against NumPy and hold the 8K forward figure to 65 dB."""
import sys
from pathlib import Path

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "fft"))
import check as fft_check  # noqa: E402

TARGET_DB = 65.0


def main():
    out = Path(sys.argv[1])
    failures, results = fft_check.check(out, verbose=False)
    groups = {}
    for _job, points, inverse, _source, _cycles, sqnr, _norm, _bound in results:
        groups.setdefault((points, inverse), []).append(sqnr)
    for (points, inverse), values in sorted(groups.items(), reverse=True):
        name = f"{'8K' if points == 8192 else '2K'} {'inverse' if inverse else 'forward'}"
        print(f"SQNR {name}: worst {min(values):.2f} dB, mean {np.mean(values):.2f} dB "
              f"over {len(values)} transforms of full-scale random 64-QAM")
    forward_8k = groups.get((8192, 0), [])
    if not forward_8k:
        failures.append("no 8K forward transform measured")
    elif min(forward_8k) < TARGET_DB:
        failures.append(f"8K forward SQNR {min(forward_8k):.2f} dB below the {TARGET_DB} dB target")
    for line in failures:
        print("FAIL", line)
    if failures:
        return 1
    print(f"CHECK PASSED: 8K forward SQNR at least {TARGET_DB} dB")
    return 0


if __name__ == "__main__":
    sys.exit(main())
