#!/usr/bin/env python3
"""vb_gisync vectors with a strong echo (0.85 to 0.95 at half to all of the guard): gen.py OUTDIR SEED."""
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "gisync"))
import gen  # noqa: E402

if __name__ == "__main__":
    gen.main(gains=(0.85, 0.95), delays=(0.5, 1.0), steps=())
