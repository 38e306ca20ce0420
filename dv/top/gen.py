"""Puts the carrier position table and the tap estimator's gain table into the run folder."""

import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]

if __name__ == "__main__":
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    shutil.copy(ROOT / "dv" / "tests" / "cases" / "dvbt_positions.txt", out / "dvbt_positions.txt")
    subprocess.run([sys.executable, str(ROOT / "scripts" / "gen_tapest_gain.py"), "--output",
                    str(out / "tapest_gain.txt")], check=True)
