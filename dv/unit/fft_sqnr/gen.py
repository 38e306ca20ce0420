#!/usr/bin/env python3
"""Write full-scale random 64-QAM transforms for the SQNR measurement."""
import sys
from pathlib import Path

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "fft"))
import gen as fft_gen  # noqa: E402

# mode inv src half set reset race selftest kind (columns as in the fft test)
JOBS = [
    (1, 0, 0, 0, 0, 0, 0, 0, "qam12"),
    (1, 0, 0, 1, 0, 0, 1, 0, "qam12"),
    (1, 0, 0, 0, 0, 0, 1, 0, "qam12"),
    (0, 0, 0, 1, 0, 0, 0, 0, "qam12"),
    (0, 0, 0, 0, 0, 0, 1, 0, "qam12"),
    (1, 1, 1, 0, 0, 0, 0, 0, "qam18"),
    (1, 1, 1, 0, 1, 0, 0, 0, "qam18"),
    (0, 1, 1, 0, 0, 0, 0, 0, "qam18"),
    (0, 1, 1, 0, 1, 0, 0, 0, "qam18"),
]


def main():
    fft_gen.write_jobs(Path(sys.argv[1]), int(sys.argv[2]) if len(sys.argv) > 2 else 1, JOBS)
    return 0


if __name__ == "__main__":
    sys.exit(main())
