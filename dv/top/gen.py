"""Copies the carrier position table into the run folder, where the transmitter reads it."""

import shutil
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]

if __name__ == "__main__":
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    shutil.copy(ROOT / "dv" / "tests" / "cases" / "dvbt_positions.txt", out / "dvbt_positions.txt")
