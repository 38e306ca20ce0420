#!/usr/bin/env python3
"""Check the RTL reciprocal of every mantissa against NumPy's 2^31 / m."""
import os
import sys

import numpy as np

BOUND = 2.0


def main():
    out = sys.argv[1]
    path = os.path.join(out, "recip_out.txt")
    if not os.path.exists(path):
        print(f"FAIL: {path} missing")
        return 1
    data = np.loadtxt(path, dtype=np.int64)
    mantissas = np.arange(1 << 15, 1 << 16, dtype=np.int64)
    if data.shape != (len(mantissas), 2) or not np.array_equal(data[:, 0], mantissas):
        print("FAIL: recip_out.txt does not cover every mantissa once")
        return 1
    error = np.abs(data[:, 1] - 2.0**31 / mantissas)
    worst = int(np.argmax(error))
    print(f"reciprocal: worst error {error[worst]:.3f} LSB at mantissa {mantissas[worst]}, "
          f"bound {BOUND}")
    if error[worst] >= BOUND:
        print("FAIL: reciprocal outside its bound")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
