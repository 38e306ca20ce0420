#!/usr/bin/env python3
"""Compare the dump of the SystemVerilog tap-estimator model with tapest_model.py."""

import runpy
import sys
from pathlib import Path

sys.argv[0] = str(Path(__file__).resolve().parents[1] / "tapest" / "check.py")
runpy.run_path(sys.argv[0], run_name="__main__")
