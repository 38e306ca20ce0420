#!/usr/bin/env python3
"""Same cases as tb_tapest, for the SystemVerilog tap-estimator model."""

import runpy
import sys
from pathlib import Path

sys.argv[0] = str(Path(__file__).resolve().parents[1] / "tapest" / "gen.py")
runpy.run_path(sys.argv[0], run_name="__main__")
